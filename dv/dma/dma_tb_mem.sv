// AXI4 slave memory for the msv_dma testbench, with random latency, backpressure on every
// channel, read data of the two IDs interleaved beat by beat, and SLVERR on configured ranges
module dma_tb_mem
  import msv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [AXI_ID_W-1:0] axi_awid,
    input  logic [  ADDR_W-1:0] axi_awaddr,
    input  logic [         7:0] axi_awlen,
    input  logic                axi_awvalid,
    output logic                axi_awready,

    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,
    input  logic                  axi_wvalid,
    output logic                  axi_wready,

    output logic [AXI_ID_W-1:0] axi_bid,
    output logic [         1:0] axi_bresp,
    output logic                axi_bvalid,
    input  logic                axi_bready,

    input  logic [AXI_ID_W-1:0] axi_arid,
    input  logic [  ADDR_W-1:0] axi_araddr,
    input  logic [         7:0] axi_arlen,
    input  logic                axi_arvalid,
    output logic                axi_arready,

    output logic [  AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [           1:0] axi_rresp,
    output logic                  axi_rlast,
    output logic                  axi_rvalid,
    input  logic                  axi_rready
);

  typedef longint unsigned addr_t;

  typedef struct {
    int unsigned id;
    addr_t addr;
    int unsigned beats;
    longint unsigned due;
  } burst_t;

  typedef struct {
    longint unsigned due;
    addr_t addr;
    logic [1:0] resp;
  } bresp_t;

  // One failing burst, in the order its first error reached the master
  typedef struct {
    bit write;
    int unsigned id;
    addr_t addr;
    logic [1:0] resp;
  } fail_t;

  // Knobs, set by the testbench
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned lat_min = 2;
  int unsigned lat_max = 8;
  int unsigned b_lat_min = 2;
  int unsigned b_lat_max = 8;
  addr_t err_lo[$];
  addr_t err_hi[$];
  logic [1:0] err_resp = 2'b10;
  // Hold a failing read beat and a failing write response until both can go in one cycle
  bit pair_errors = 0;

  // Contents and observations
  logic [7:0] mem[addr_t];
  bit written[addr_t];
  int unsigned errors = 0;
  int unsigned reads_open = 0;
  int unsigned reads_open_max = 0;
  int unsigned ar_count[2];
  int unsigned aw_count = 0;
  int unsigned w_beats_total = 0;
  int unsigned w_beats_empty = 0;
  int unsigned crossings = 0;
  int unsigned r_switches = 0;
  burst_t ar_log[$];
  fail_t fail_log[$];

  longint unsigned cycle = 0;
  burst_t rq[2][$];
  burst_t awq[$];
  bresp_t bq[$];
  int unsigned r_beat[2];
  bit r_failed[2];
  int unsigned r_id = 0;
  int unsigned w_beat = 0;
  bit w_err = 0;
  bit r_go;
  bit r_err;
  bit r_last;
  int unsigned r_pick;
  logic [AXI_DATA_W-1:0] r_data;
  bit b_go;
  bit b_err;

  function automatic bit in_error(addr_t a);
    foreach (err_lo[i]) if (a >= err_lo[i] && a < err_hi[i]) return 1;
    return 0;
  endfunction

  function automatic logic [7:0] read_byte(addr_t a);
    if (mem.exists(a)) return mem[a];
    return 8'(a ^ (a >> 8) ^ 8'h5a);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic longint unsigned latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic longint unsigned b_latency();
    return longint'($urandom_range(b_lat_max, b_lat_min));
  endfunction

  function automatic void note(string what);
    errors++;
    $display("MEM ERROR @%0d: %s", cycle, what);
  endfunction

  function automatic void check_page(addr_t a, int unsigned beats, string ch);
    if ((a % 4096) + beats * 32 > 4096) begin
      crossings++;
      note($sformatf("%s burst at %h of %0d beats crosses 4 KB", ch, a, beats));
    end
    if (a % 32 != 0) note($sformatf("%s burst at %h misaligned", ch, a));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 0;
      axi_awready <= 0;
      axi_wready  <= 0;
      axi_rvalid  <= 0;
      axi_bvalid  <= 0;
      rq[0].delete();
      rq[1].delete();
      awq.delete();
      bq.delete();
      r_beat = '{0, 0};
      r_failed = '{0, 0};
      w_beat = 0;
      w_err = 0;
      reads_open = 0;
    end else begin
      cycle++;

      // Read address
      if (axi_arvalid && axi_arready) begin
        burst_t b;
        b.id = int'(axi_arid);
        b.addr = axi_araddr;
        b.beats = int'(axi_arlen) + 1;
        b.due = cycle + latency();
        check_page(b.addr, b.beats, "AR");
        if (b.id > 1) note($sformatf("AR ID %0d", b.id));
        else begin
          rq[b.id].push_back(b);
          ar_count[b.id]++;
        end
        ar_log.push_back(b);
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
      end
      axi_arready <= chance(ar_ready_pct);

      // Read data. Each ID keeps its own beat count, so the two IDs can take turns on any beat.
      if (axi_rvalid && axi_rready) begin
        if (axi_rresp != 2'b00 && !r_failed[r_id]) begin
          fail_t f;
          f.write = 0;
          f.id = r_id;
          f.addr = rq[r_id][0].addr;
          f.resp = axi_rresp;
          fail_log.push_back(f);
          r_failed[r_id] = 1;
        end
        if (axi_rlast) begin
          r_failed[r_id] = 0;
          void'(rq[r_id].pop_front());
          reads_open--;
          r_beat[r_id] = 0;
        end else begin
          r_beat[r_id]++;
        end
      end
      r_go = 0;
      r_err = 0;
      if (!axi_rvalid || axi_rready) begin
        axi_rvalid <= 0;
        if (chance(r_valid_pct)) begin
          bit ok0;
          bit ok1;
          ok0 = rq[0].size() != 0 && rq[0][0].due <= cycle;
          ok1 = rq[1].size() != 0 && rq[1][0].due <= cycle;
          if (ok0 && ok1) r_pick = $urandom_range(1);
          else r_pick = ok0 ? 0 : 1;
          if (ok0 || ok1) begin
            burst_t b;
            b = rq[r_pick][0];
            r_go = 1;
            for (int unsigned i = 0; i < 32; i++) begin
              r_data[8*i+:8] = read_byte(b.addr + 32 * r_beat[r_pick] + i);
              if (in_error(b.addr + 32 * r_beat[r_pick] + i)) r_err = 1;
            end
            r_last = (r_beat[r_pick] + 1 == b.beats);
          end
        end
      end

      // Write address
      if (axi_awvalid && axi_awready) begin
        burst_t b;
        b.id = int'(axi_awid);
        b.addr = axi_awaddr;
        b.beats = int'(axi_awlen) + 1;
        b.due = 0;
        check_page(b.addr, b.beats, "AW");
        if (b.beats > 16) note("AW burst longer than 16 beats");
        awq.push_back(b);
        aw_count++;
      end
      axi_awready <= chance(aw_ready_pct);

      // Write data, taken only behind its address
      if (axi_wvalid && axi_wready) begin
        burst_t b;
        b = awq[0];
        for (int unsigned i = 0; i < 32; i++) begin
          if (axi_wstrb[i]) begin
            mem[b.addr+32*w_beat+i] = axi_wdata[8*i+:8];
            written[b.addr+32*w_beat+i] = 1;
          end
          if (in_error(b.addr + 32 * w_beat + i)) w_err = 1;
        end
        w_beats_total++;
        if (axi_wstrb == '0) w_beats_empty++;
        if (axi_wlast != (w_beat + 1 == b.beats)) begin
          note($sformatf("WLAST %0d on beat %0d of %0d", axi_wlast, w_beat, b.beats));
        end
        if (w_beat + 1 == b.beats) begin
          bresp_t r;
          r.due  = cycle + b_latency();
          r.addr = b.addr;
          r.resp = w_err ? err_resp : 2'b00;
          bq.push_back(r);
          void'(awq.pop_front());
          w_beat = 0;
          w_err  = 0;
        end else begin
          w_beat++;
        end
      end
      axi_wready <= (awq.size() != 0) && chance(w_ready_pct);

      // Write response
      if (axi_bvalid && axi_bready) begin
        if (axi_bresp != 2'b00) begin
          fail_t f;
          f.write = 1;
          f.id = 0;
          f.addr = bq[0].addr;
          f.resp = axi_bresp;
          fail_log.push_back(f);
        end
        void'(bq.pop_front());
      end
      b_go = 0;
      b_err = 0;
      if (!axi_bvalid || axi_bready) begin
        axi_bvalid <= 0;
        if (bq.size() != 0 && bq[0].due <= cycle && chance(b_valid_pct)) begin
          b_go  = 1;
          b_err = bq[0].resp != 2'b00;
        end
      end

      // Present the read beat and the write response, pairing their errors if asked
      if (pair_errors && r_go && r_err && !(b_go && b_err)) r_go = 0;
      if (pair_errors && b_go && b_err && !(r_go && r_err)) b_go = 0;
      if (r_go) begin
        // A switch inside an unfinished burst of the other ID is an interleave
        if (r_pick != r_id && r_beat[r_id] != 0) r_switches++;
        r_id = r_pick;
        axi_rvalid <= 1;
        axi_rid <= AXI_ID_W'(r_pick);
        axi_rdata <= r_data;
        axi_rresp <= r_err ? err_resp : 2'b00;
        axi_rlast <= r_last;
      end
      if (b_go) begin
        axi_bvalid <= 1;
        axi_bid <= '0;
        axi_bresp <= bq[0].resp;
      end
    end
  end

endmodule
