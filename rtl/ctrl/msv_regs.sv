// APB4 register file, interrupt status and event counters of the control plane.
// Every access completes in its access phase, reads come straight from the register
// and status values, and writes take effect at the end of the access phase. msv_cmd
// owns the ring heads, halts, captures and slot time, which are shown here read-only.
module msv_regs
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    input  logic                             clk,
    // The bound checker's disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [  APB_ADDR_W-1:0] apb_paddr,
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic          [  APB_DATA_W-1:0] apb_pwdata,
    input  logic          [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic          [             2:0] apb_pprot,
    output logic          [  APB_DATA_W-1:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
    output msv_regs_cfg_t                    regs_cmd_cfg,
    input  msv_cmd_stat_t                    cmd_regs_stat,
    output logic                             irq
);

  // Global register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADMIT_WINDOW = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_PREFETCH_ALLOW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_WRITE_ALLOW = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRUNC_FRAC = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMEBASE_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMEBASE_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT_COUNT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT_TIME_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT_TIME_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBJUMP_OLD_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBJUMP_OLD_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBJUMP_NEW_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBJUMP_NEW_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUSERR_ADDR_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUSERR_ADDR_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUSERR_INFO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_JOBS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_DEADLINE_MISS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_RELEASE_CONFLICT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_DEFLATIONS = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_TRUNCATIONS = 12'h070;

  // Ring blocks
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_STEP = 12'h040;
  localparam logic [5:0] RING_DRING_BASE_LO = 6'h00;
  localparam logic [5:0] RING_DRING_BASE_HI = 6'h04;
  localparam logic [5:0] RING_DRING_SIZE = 6'h08;
  localparam logic [5:0] RING_DRING_HEAD = 6'h0C;
  localparam logic [5:0] RING_DRING_TAIL = 6'h10;
  localparam logic [5:0] RING_CRING_BASE_LO = 6'h14;
  localparam logic [5:0] RING_CRING_BASE_HI = 6'h18;
  localparam logic [5:0] RING_CRING_SIZE = 6'h1C;
  localparam logic [5:0] RING_CRING_HEAD = 6'h20;
  localparam logic [5:0] RING_CRING_TAIL = 6'h24;
  localparam logic [5:0] RING_RING_CTRL = 6'h28;
  localparam logic [5:0] RING_RING_STATUS = 6'h2C;

  // Reset values
  localparam logic [31:0] RESET_ID = 32'h4D53_5644;
  localparam logic [31:0] RESET_ADMIT_WINDOW = 32'd8192;
  localparam logic [31:0] RESET_PREFETCH_ALLOW = 32'd1024;
  localparam logic [31:0] RESET_WRITE_ALLOW = 32'd256;
  localparam logic [7:0] BUILD_VERSION = 8'd1;

  localparam int unsigned DESC_ALIGN_BITS = 6;

  typedef struct packed {
    logic [ADDR_W-1:0] dring_base;
    logic [RING_IDX_W-1:0] dring_size;
    logic [RING_IDX_W-1:0] dring_tail;
    logic [ADDR_W-1:0] cring_base;
    logic [RING_IDX_W-1:0] cring_size;
    logic [RING_IDX_W-1:0] cring_tail;
    logic enable;
  } ring_regs_t;

  ring_regs_t [RINGS-1:0] ring_q;
  logic [31:0] admit_window_q;
  logic [31:0] prefetch_allow_q;
  logic [31:0] write_allow_q;
  logic [31:0] trunc_frac_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [31:0] timebase_hi_q;
  logic [31:0] cnt_jobs_q;
  logic [31:0] cnt_deadline_q;
  logic [31:0] cnt_conflict_q;
  logic [31:0] cnt_defl_q;
  logic [31:0] cnt_trunc_q;
  logic ready_q;
  logic irq_q;

  logic access;
  logic wr_en;
  logic rd_en;
  logic ring_hit;
  logic [RING_W-1:0] ring_sel;
  logic [5:0] ring_off;
  logic mapped;
  logic [31:0] rd_data;
  logic [RINGS-1:0] ring_enable_set;
  logic [RINGS-1:0] dring_head_we;
  logic [RINGS-1:0] cring_head_we;

  // Address decode
  assign access = apb_psel && apb_penable && ready_q;
  assign wr_en = access && apb_pwrite && mapped;
  assign rd_en = access && !apb_pwrite && mapped;
  assign ring_hit = (apb_paddr[11:8] == ADDR_RING_BASE[11:8]);
  assign ring_sel = apb_paddr[$clog2(ADDR_RING_STEP)+:RING_W];
  assign ring_off = apb_paddr[5:0];

  always_comb begin
    mapped = 1'b0;
    if (apb_paddr[1:0] == 2'b00) begin
      if (ring_hit) begin
        mapped = (ring_off <= RING_RING_STATUS);
      end else begin
        unique case (apb_paddr)
          ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_ADMIT_WINDOW, ADDR_PREFETCH_ALLOW,
          ADDR_WRITE_ALLOW, ADDR_TRUNC_FRAC, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
          ADDR_TIMEBASE_LO, ADDR_TIMEBASE_HI, ADDR_SLOT_COUNT, ADDR_SLOT_TIME_LO,
          ADDR_SLOT_TIME_HI, ADDR_TBJUMP_OLD_LO, ADDR_TBJUMP_OLD_HI, ADDR_TBJUMP_NEW_LO,
          ADDR_TBJUMP_NEW_HI, ADDR_BUSERR_ADDR_LO, ADDR_BUSERR_ADDR_HI, ADDR_BUSERR_INFO,
          ADDR_CNT_JOBS, ADDR_CNT_DEADLINE_MISS, ADDR_CNT_RELEASE_CONFLICT,
          ADDR_CNT_DEFLATIONS, ADDR_CNT_TRUNCATIONS:
          mapped = 1'b1;
          default: mapped = 1'b0;
        endcase
      end
    end
  end

  // Ready goes high only once the block is out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = access && !mapped;

  // Read mux
  always_comb begin
    msv_ring_stat_t ring_stat;
    ring_regs_t ring_reg;
    ring_stat = cmd_regs_stat.ring[ring_sel];
    ring_reg  = ring_q[ring_sel];
    rd_data   = '0;
    if (ring_hit) begin
      unique case (ring_off)
        RING_DRING_BASE_LO: rd_data = ring_reg.dring_base[31:0];
        RING_DRING_BASE_HI: rd_data = ring_reg.dring_base[63:32];
        RING_DRING_SIZE: rd_data = {16'd0, ring_reg.dring_size};
        RING_DRING_HEAD: rd_data = {16'd0, ring_stat.dring_head};
        RING_DRING_TAIL: rd_data = {16'd0, ring_reg.dring_tail};
        RING_CRING_BASE_LO: rd_data = ring_reg.cring_base[31:0];
        RING_CRING_BASE_HI: rd_data = ring_reg.cring_base[63:32];
        RING_CRING_SIZE: rd_data = {16'd0, ring_reg.cring_size};
        RING_CRING_HEAD: rd_data = {16'd0, ring_stat.cring_head};
        RING_CRING_TAIL: rd_data = {16'd0, ring_reg.cring_tail};
        RING_RING_CTRL: rd_data = {31'd0, ring_reg.enable};
        RING_RING_STATUS:
        rd_data = {23'd0, ring_stat.phase, ring_stat.error, 3'd0, ring_stat.halted};
        default: rd_data = '0;
      endcase
    end else begin
      unique case (apb_paddr)
        ADDR_ID: rd_data = RESET_ID;
        ADDR_BUILD: rd_data = {BUILD_VERSION, 8'(LANES), 8'(M_MAX), 8'(K_MAX)};
        ADDR_STATUS: begin
          rd_data[0] = cmd_regs_stat.idle;
          for (int r = 0; r < RINGS; r++) rd_data[4+r] = cmd_regs_stat.ring[r].halted;
        end
        ADDR_ADMIT_WINDOW: rd_data = admit_window_q;
        ADDR_PREFETCH_ALLOW: rd_data = prefetch_allow_q;
        ADDR_WRITE_ALLOW: rd_data = write_allow_q;
        ADDR_TRUNC_FRAC: rd_data = trunc_frac_q;
        ADDR_IRQ_STATUS: rd_data = {24'd0, irq_status_q};
        ADDR_IRQ_ENABLE: rd_data = {24'd0, irq_enable_q};
        ADDR_TIMEBASE_LO: rd_data = cmd_regs_stat.timebase[31:0];
        ADDR_TIMEBASE_HI: rd_data = timebase_hi_q;
        ADDR_SLOT_COUNT: rd_data = cmd_regs_stat.slot_count;
        ADDR_SLOT_TIME_LO: rd_data = cmd_regs_stat.slot_time[31:0];
        ADDR_SLOT_TIME_HI: rd_data = cmd_regs_stat.slot_time[63:32];
        ADDR_TBJUMP_OLD_LO: rd_data = cmd_regs_stat.tbjump_old[31:0];
        ADDR_TBJUMP_OLD_HI: rd_data = cmd_regs_stat.tbjump_old[63:32];
        ADDR_TBJUMP_NEW_LO: rd_data = cmd_regs_stat.tbjump_new[31:0];
        ADDR_TBJUMP_NEW_HI: rd_data = cmd_regs_stat.tbjump_new[63:32];
        ADDR_BUSERR_ADDR_LO: rd_data = cmd_regs_stat.buserr_addr[31:0];
        ADDR_BUSERR_ADDR_HI: rd_data = cmd_regs_stat.buserr_addr[63:32];
        ADDR_BUSERR_INFO: begin
          rd_data[31]  = cmd_regs_stat.buserr_seen;
          rd_data[5:4] = cmd_regs_stat.buserr_resp;
          rd_data[3:2] = cmd_regs_stat.buserr_ring;
          rd_data[1:0] = cmd_regs_stat.buserr_source;
        end
        ADDR_CNT_JOBS: rd_data = cnt_jobs_q;
        ADDR_CNT_DEADLINE_MISS: rd_data = cnt_deadline_q;
        ADDR_CNT_RELEASE_CONFLICT: rd_data = cnt_conflict_q;
        ADDR_CNT_DEFLATIONS: rd_data = cnt_defl_q;
        ADDR_CNT_TRUNCATIONS: rd_data = cnt_trunc_q;
        default: rd_data = '0;
      endcase
    end
  end

  assign apb_prdata = rd_en ? rd_data : '0;

  // Ring registers
  always_comb begin
    ring_enable_set = '0;
    dring_head_we   = '0;
    cring_head_we   = '0;
    if (wr_en && ring_hit) begin
      if ((ring_off == RING_RING_CTRL) && apb_pwdata[0] && !ring_q[ring_sel].enable) begin
        ring_enable_set[ring_sel] = 1'b1;
      end
      if (!ring_q[ring_sel].enable) begin
        dring_head_we[ring_sel] = (ring_off == RING_DRING_HEAD);
        cring_head_we[ring_sel] = (ring_off == RING_CRING_HEAD);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else if (wr_en && ring_hit) begin
      unique case (ring_off)
        RING_DRING_TAIL: ring_q[ring_sel].dring_tail <= apb_pwdata[RING_IDX_W-1:0];
        RING_CRING_TAIL: ring_q[ring_sel].cring_tail <= apb_pwdata[RING_IDX_W-1:0];
        RING_RING_CTRL:  ring_q[ring_sel].enable <= apb_pwdata[0];
        default: begin
          if (!ring_q[ring_sel].enable) begin
            unique case (ring_off)
              RING_DRING_BASE_LO: begin
                ring_q[ring_sel].dring_base[31:0] <= {apb_pwdata[31:DESC_ALIGN_BITS], 6'd0};
              end
              RING_DRING_BASE_HI: ring_q[ring_sel].dring_base[63:32] <= apb_pwdata;
              RING_DRING_SIZE: ring_q[ring_sel].dring_size <= apb_pwdata[RING_IDX_W-1:0];
              RING_CRING_BASE_LO: begin
                ring_q[ring_sel].cring_base[31:0] <= {apb_pwdata[31:DESC_ALIGN_BITS], 6'd0};
              end
              RING_CRING_BASE_HI: ring_q[ring_sel].cring_base[63:32] <= apb_pwdata;
              RING_CRING_SIZE: ring_q[ring_sel].cring_size <= apb_pwdata[RING_IDX_W-1:0];
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // Global configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_window_q <= RESET_ADMIT_WINDOW;
      prefetch_allow_q <= RESET_PREFETCH_ALLOW;
      write_allow_q <= RESET_WRITE_ALLOW;
      trunc_frac_q <= '0;
      irq_enable_q <= '0;
    end else if (wr_en && !ring_hit) begin
      unique case (apb_paddr)
        ADDR_ADMIT_WINDOW: admit_window_q <= apb_pwdata;
        ADDR_PREFETCH_ALLOW: prefetch_allow_q <= apb_pwdata;
        ADDR_WRITE_ALLOW: write_allow_q <= apb_pwdata;
        ADDR_TRUNC_FRAC: trunc_frac_q <= apb_pwdata;
        ADDR_IRQ_ENABLE: irq_enable_q <= apb_pwdata[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // Interrupt status, a same-cycle event wins over the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      logic [IRQ_W-1:0] clear;
      clear = (wr_en && (apb_paddr == ADDR_IRQ_STATUS)) ? apb_pwdata[IRQ_W-1:0] : '0;
      irq_status_q <= (irq_status_q & ~clear) | cmd_regs_stat.irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Upper timebase half latched by a TIMEBASE_LO read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_hi_q <= '0;
    end else if (rd_en && (apb_paddr == ADDR_TIMEBASE_LO)) begin
      timebase_hi_q <= cmd_regs_stat.timebase[63:32];
    end
  end

  // Counters, a same-cycle event is counted after the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_jobs_q <= '0;
      cnt_deadline_q <= '0;
      cnt_conflict_q <= '0;
      cnt_defl_q <= '0;
      cnt_trunc_q <= '0;
    end else begin
      logic global_wr;
      global_wr = wr_en && !ring_hit;
      cnt_jobs_q <= ((global_wr && (apb_paddr == ADDR_CNT_JOBS)) ? 32'd0 : cnt_jobs_q)
          + 32'(cmd_regs_stat.cnt_jobs_inc);
      cnt_deadline_q <= ((global_wr && (apb_paddr == ADDR_CNT_DEADLINE_MISS)) ? 32'd0 :
          cnt_deadline_q) + 32'(cmd_regs_stat.cnt_deadline_inc);
      cnt_conflict_q <= ((global_wr && (apb_paddr == ADDR_CNT_RELEASE_CONFLICT)) ? 32'd0 :
          cnt_conflict_q) + 32'(cmd_regs_stat.cnt_conflict_inc);
      cnt_defl_q <= ((global_wr && (apb_paddr == ADDR_CNT_DEFLATIONS)) ? 32'd0 : cnt_defl_q)
          + 32'(cmd_regs_stat.cnt_defl_add);
      cnt_trunc_q <= ((global_wr && (apb_paddr == ADDR_CNT_TRUNCATIONS)) ? 32'd0 : cnt_trunc_q)
          + 32'(cmd_regs_stat.cnt_trunc_add);
    end
  end

  // Configuration to msv_cmd
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      regs_cmd_cfg.ring[r].dring_base = ring_q[r].dring_base;
      regs_cmd_cfg.ring[r].dring_size = ring_q[r].dring_size;
      regs_cmd_cfg.ring[r].dring_tail = ring_q[r].dring_tail;
      regs_cmd_cfg.ring[r].cring_base = ring_q[r].cring_base;
      regs_cmd_cfg.ring[r].cring_size = ring_q[r].cring_size;
      regs_cmd_cfg.ring[r].cring_tail = ring_q[r].cring_tail;
      regs_cmd_cfg.ring[r].enable = ring_q[r].enable;
      regs_cmd_cfg.ring[r].enable_set = ring_enable_set[r];
      regs_cmd_cfg.ring[r].dring_head_we = dring_head_we[r];
      regs_cmd_cfg.ring[r].cring_head_we = cring_head_we[r];
      regs_cmd_cfg.ring[r].head_wdata = apb_pwdata[RING_IDX_W-1:0];
    end
    regs_cmd_cfg.admit_window = admit_window_q;
    regs_cmd_cfg.prefetch_allow = prefetch_allow_q;
    regs_cmd_cfg.write_allow = write_allow_q;
    regs_cmd_cfg.trunc_frac = trunc_frac_q;
  end

  logic unused_apb;
  assign unused_apb = ^{apb_pstrb, apb_pprot};

endmodule
