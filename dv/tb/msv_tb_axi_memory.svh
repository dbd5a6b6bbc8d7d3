// AXI4 slave memory model with protocol checks of the master

class msv_tb_axi_knobs;
  int ar_ready_percent = 100;
  int r_valid_percent = 100;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_valid_percent = 100;
  int read_latency_min = 2;
  int read_latency_max = 8;
  int write_latency_min = 1;
  int write_latency_max = 4;
  // Write response latency of a burst that carries this owner key, in place of the range above
  int owner_write_latency[int];
  // Read latency of one ID, in place of the range above
  int id_latency_min[int];
  int id_latency_max[int];
  // Chance that the next read beat comes from another ID's burst, as AXI4 allows
  int read_interleave_percent = 50;
  // Chance that a burst of another ID that is ready takes the next beat in the middle of a burst
  int read_switch_percent = 0;
  // Cycles that WREADY stays low after every accepted write beat
  int w_beat_gap = 0;
  // Hold an error read beat and an error write response until both can go in one cycle
  bit pair_errors = 0;
  int pair_timeout = 20_000;

  function void set_ready_percent(int percent);
    ar_ready_percent = percent;
    r_valid_percent  = percent;
    aw_ready_percent = percent;
    w_ready_percent  = percent;
    b_valid_percent  = percent;
  endfunction
endclass

class msv_tb_read_burst;
  bit [3:0] id;
  longint unsigned addr;
  int beats;
  int beat;
  longint unsigned ready_cycle;
  bit [1:0] resp;
endclass

class msv_tb_write_burst;
  bit [3:0] id;
  longint unsigned addr;
  int beats;
  int beat;
  longint unsigned ready_cycle;
  longint unsigned aw_cycle;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  longint unsigned b_cycle;
  bit [1:0] resp;
  int owners[$];
endclass

// An error response as it was accepted by the master
class msv_tb_error_event;
  longint unsigned cycle;
  longint unsigned timebase;
  bit is_write;
  longint unsigned addr;
  int beats;
  bit [1:0] resp;
endclass

class msv_tb_error_region;
  longint unsigned base;
  longint unsigned size;
  bit [1:0] resp;
  bit on_read;
  bit on_write;
endclass

class msv_tb_axi_memory;
  virtual msv_tb_axi_if vif;
  virtual msv_tb_sys_if sys;
  msv_tb_axi_knobs knobs;

  // Contents by beat index (address / 32)
  bit [255:0] data[longint unsigned];
  bit [31:0] written[longint unsigned];
  bit [31:0] permitted[longint unsigned];
  int owner[longint unsigned];
  bit [1:0] last_write_resp[longint unsigned];

  // Write completion by owner, and the longest wait from a burst's last beat to its response
  longint unsigned owner_last_b_timebase[int];
  longint unsigned owner_last_b_cycle[int];
  longint unsigned write_response_latency_max;
  int owner_b_count[int];
  bit owner_b_error[int];

  msv_tb_error_region error_regions[$];

  // Read bursts the block may issue: channel row parts and descriptor slots, by address
  int expected_read_beats[longint unsigned];
  bit check_read_addresses = 1;
  msv_tb_error_region slow_regions[$];
  int slow_latency = 4000;
  // Read bursts by address whose data waits until the given cycle of this model
  longint unsigned read_hold_until[longint unsigned];
  // Write bursts by address whose response comes this many cycles after their last beat
  int write_latency_at[longint unsigned];

  // Read state
  msv_tb_read_burst pending_reads[$];
  msv_tb_read_burst current_read;
  int reads_outstanding;
  int reads_outstanding_peak;
  bit r_valid_driven;

  // Write state
  msv_tb_write_burst write_addresses[$];
  bit [255:0] write_beat_data[$];
  bit [31:0] write_beat_strobe[$];
  bit write_beat_last[$];
  msv_tb_write_burst responses[$];
  bit b_valid_driven;

  // Error responses accepted, in order
  msv_tb_error_event error_events[$];
  longint unsigned paired_error_cycle;
  int paired_errors;
  longint unsigned pair_wait_start;
  msv_tb_read_burst last_beat_burst;
  int read_interleaves;
  // +TRACE_READS=1 prints every read burst as it is accepted and every interleaved beat, 2 also
  // every read beat
  int trace_reads;

  bit ar_ready_driven;
  bit aw_ready_driven;
  bit w_ready_driven;
  int w_gap_left;

  // Previous-cycle payloads for the stability rule
  bit ar_waiting;
  bit [80:0] ar_payload;
  bit aw_waiting;
  bit [80:0] aw_payload;
  bit w_waiting;
  bit [288:0] w_payload;

  longint unsigned cycle;
  longint unsigned timebase_now;
  // Timebase of every cycle, by the cycle number of this model, when log_timebase is set
  bit log_timebase;
  longint unsigned timebase_log[$];
  int cycles_out_of_reset;
  int read_bursts;
  int write_bursts;
  int write_responses;
  int writes_outstanding_peak;
  // Every answered write burst with the cycles of its handshakes, when log_writes is set
  bit log_writes;
  msv_tb_write_burst write_log[$];
  int protocol_errors;

  function new(virtual msv_tb_axi_if vif, virtual msv_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    knobs = new();
    void'($value$plusargs("TRACE_READS=%d", trace_reads));
  endfunction

  // Backdoor access
  function bit [7:0] read_byte(longint unsigned addr);
    bit [255:0] beat;
    beat = beat_data(addr >> 5);
    return beat[8*(addr&31)+:8];
  endfunction

  function void write_byte(longint unsigned addr, bit [7:0] value);
    bit [255:0] beat;
    beat = beat_data(addr >> 5);
    beat[8*(addr&31)+:8] = value;
    data[addr>>5] = beat;
  endfunction

  function bit [63:0] read_word64(longint unsigned addr);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = read_byte(addr + i);
    end
    return value;
  endfunction

  function void write_word64(longint unsigned addr, bit [63:0] value);
    for (int i = 0; i < 8; i++) begin
      write_byte(addr + i, value[8*i+:8]);
    end
  endfunction

  function void write_word32(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) begin
      write_byte(addr + i, value[8*i+:8]);
    end
  endfunction

  // Bytes of [addr, addr + size) that the block wrote
  // Timebase the block saw in a cycle of this model, with log_timebase set
  function longint unsigned timebase_at(longint unsigned at_cycle);
    return timebase_log[at_cycle-1];
  endfunction

  function int count_written(longint unsigned addr, longint unsigned size);
    int count = 0;
    for (longint unsigned a = addr; a < addr + size; a++) begin
      if (written.exists(a >> 5) && written[a>>5][a&31]) count++;
    end
    return count;
  endfunction

  function bit byte_written(longint unsigned addr);
    return written.exists(addr >> 5) && written[addr>>5][addr&31];
  endfunction

  function void clear_written(longint unsigned addr, longint unsigned size);
    for (longint unsigned a = addr; a < addr + size; a++) begin
      if (written.exists(a >> 5)) written[a>>5][a&31] = 1'b0;
    end
  endfunction

  // Bytes the block may write, with the owner charged for their responses
  function void permit(longint unsigned addr, longint unsigned size, int write_owner,
                       bit allow = 1);
    for (longint unsigned a = addr; a < addr + size; a++) begin
      if (!permitted.exists(a >> 5)) permitted[a>>5] = '0;
      permitted[a>>5][a&31] = allow;
      owner[a>>5] = write_owner;
    end
  endfunction

  function void add_error_region(longint unsigned base, longint unsigned size, bit [1:0] resp,
                                 bit on_read, bit on_write);
    msv_tb_error_region region;
    region = new();
    region.base = base;
    region.size = size;
    region.resp = resp;
    region.on_read = on_read;
    region.on_write = on_write;
    error_regions.push_back(region);
  endfunction

  // A channel row of the given beats, split where it crosses a 4 KB boundary
  function void expect_row(longint unsigned addr, int beats);
    longint unsigned boundary;
    boundary = (addr | 64'hfff) + 1;
    if (addr + 32 * beats > boundary) begin
      expected_read_beats[addr] = int'((boundary - addr) / 32);
      expected_read_beats[boundary] = beats - int'((boundary - addr) / 32);
    end else begin
      expected_read_beats[addr] = beats;
    end
  endfunction

  // Reads that overlap a slow region return after slow_latency cycles
  function void add_slow_region(longint unsigned base, longint unsigned size);
    msv_tb_error_region region;
    region = new();
    region.base = base;
    region.size = size;
    slow_regions.push_back(region);
  endfunction

  // Data of the read burst at addr waits until release_read names its cycle
  function void hold_read(longint unsigned addr);
    read_hold_until[addr] = 64'hffff_ffff_ffff_ffff;
  endfunction

  function void release_read(longint unsigned addr, longint unsigned at_cycle);
    read_hold_until[addr] = at_cycle;
  endfunction

  function bit read_ready(msv_tb_read_burst burst);
    if (burst.ready_cycle > cycle) return 0;
    return !read_hold_until.exists(burst.addr) || read_hold_until[burst.addr] <= cycle;
  endfunction

  function bit is_slow(longint unsigned addr, int beats);
    foreach (slow_regions[i]) begin
      if (addr < slow_regions[i].base + slow_regions[i].size &&
          addr + 32 * beats > slow_regions[i].base) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit [255:0] beat_data(longint unsigned index);
    bit [255:0] filler;
    if (data.exists(index)) return data[index];
    for (int i = 0; i < 8; i++) begin
      filler[32*i+:32] = 32'(index * 32'h9E37_79B9) ^ 32'(i * 32'h85EB_CA6B) ^ 32'h5A5A_0000;
    end
    return filler;
  endfunction

  function bit [1:0] error_response(longint unsigned addr, int beats, bit is_write);
    foreach (error_regions[i]) begin
      if (is_write ? error_regions[i].on_write : error_regions[i].on_read) begin
        if (addr < error_regions[i].base + error_regions[i].size &&
            addr + 32 * beats > error_regions[i].base) begin
          return error_regions[i].resp;
        end
      end
    end
    return RESP_OKAY;
  endfunction

  function void protocol_check(bit condition, string what);
    if (!condition) protocol_errors++;
    msv_tb_report::check(condition, $sformatf("AXI: %s", what));
  endfunction

  // Drop every transfer, as the interconnect does in reset
  function void reset_state();
    pending_reads.delete();
    current_read = null;
    reads_outstanding = 0;
    write_addresses.delete();
    write_beat_data.delete();
    write_beat_strobe.delete();
    write_beat_last.delete();
    responses.delete();
    write_responses = write_bursts;
    r_valid_driven = 0;
    b_valid_driven = 0;
    ar_ready_driven = 0;
    aw_ready_driven = 0;
    w_ready_driven = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    w_gap_left = 0;
    cycles_out_of_reset = 0;
    last_beat_burst = null;
    pair_wait_start = cycle;
  endfunction

  function bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task drive_idle();
    vif.cb.arready <= 1'b0;
    vif.cb.awready <= 1'b0;
    vif.cb.wready <= 1'b0;
    vif.cb.rvalid <= 1'b0;
    vif.cb.bvalid <= 1'b0;
    vif.cb.rid <= '0;
    vif.cb.rdata <= '0;
    vif.cb.rresp <= '0;
    vif.cb.rlast <= 1'b0;
    vif.cb.bid <= '0;
    vif.cb.bresp <= '0;
  endtask

  task run();
    reset_state();
    drive_idle();
    forever begin
      @(vif.cb);
      cycle++;
      timebase_now = sys.cb.timebase_seen;
      if (log_timebase) timebase_log.push_back(timebase_now);
      if (sys.cb.rst_n_seen !== 1'b1) begin
        // The asynchronous reset takes hold at the first edge when rst_n is low from time zero
        if (cycle > 2) check_reset_outputs();
        reset_state();
        drive_idle();
        continue;
      end
      cycles_out_of_reset++;
      sample_read_address();
      sample_read_data();
      sample_write_address();
      sample_write_data();
      sample_write_response();
      apply_write_beats();
      drive_read_address();
      decide_pair();
      drive_read_data();
      drive_write_channels();
      drive_write_response();
    end
  endtask

  function void check_reset_outputs();
    protocol_check(vif.cb.arvalid !== 1'b1 && vif.cb.awvalid !== 1'b1 && vif.cb.wvalid !== 1'b1,
                   "a VALID output is high in reset");
    protocol_check(vif.cb.rready !== 1'b1 && vif.cb.bready !== 1'b1,
                   "a READY output is high in reset");
  endfunction

  function void check_attributes(string channel, bit [1:0] burst, bit [2:0] size, bit lock,
                                 bit [3:0] cache, bit [2:0] prot, bit [3:0] qos,
                                 longint unsigned addr, int beats);
    protocol_check(burst == 2'b01, $sformatf("%s burst type %0d, not INCR", channel, burst));
    protocol_check(size == 3'd5, $sformatf("%s size %0d, not 5", channel, size));
    protocol_check(lock == 1'b0 && cache == 4'b0011 && prot == 3'b000 && qos == 4'd0, $sformatf(
                   "%s lock %0d cache %0h prot %0h qos %0h", channel, lock, cache, prot, qos));
    protocol_check(addr[4:0] == 5'd0, $sformatf(
                   "%s address 0x%0h not 32-byte aligned", channel, addr));
    protocol_check((addr & 64'hfff) + 32 * beats <= 4096, $sformatf(
                   "%s burst at 0x%0h of %0d beats crosses 4 KB", channel, addr, beats));
  endfunction

  // Read address channel
  function void sample_read_address();
    bit [80:0] payload;
    payload = {vif.cb.arid, vif.cb.araddr, vif.cb.arlen, vif.cb.arsize, vif.cb.arburst};
    if (ar_waiting) begin
      protocol_check(vif.cb.arvalid === 1'b1 && payload == ar_payload,
                     "AR dropped or changed before ARREADY");
    end
    ar_waiting = 0;
    if (vif.cb.arvalid !== 1'b1) return;
    if (!ar_ready_driven) begin
      ar_waiting = 1;
      ar_payload = payload;
      return;
    end
    begin
      msv_tb_read_burst burst;
      burst = new();
      burst.id = vif.cb.arid;
      burst.addr = vif.cb.araddr;
      burst.beats = int'(vif.cb.arlen) + 1;
      if (knobs.id_latency_min.exists(int'(burst.id))) begin
        burst.ready_cycle = cycle + longint'($urandom_range(knobs.id_latency_min[int'(burst.id)],
                                                            knobs.id_latency_max[int'(burst.id)]));
      end else begin
        burst.ready_cycle = cycle +
            longint'($urandom_range(knobs.read_latency_min, knobs.read_latency_max));
      end
      burst.resp = error_response(burst.addr, burst.beats, 0);
      if (is_slow(burst.addr, burst.beats)) burst.ready_cycle = cycle + longint'(slow_latency);
      check_attributes("AR", vif.cb.arburst, vif.cb.arsize, vif.cb.arlock, vif.cb.arcache,
                       vif.cb.arprot, vif.cb.arqos, burst.addr, burst.beats);
      protocol_check(burst.id == 4'd0 || burst.id == 4'd1, $sformatf(
                     "AR ID %0d is neither 0 nor 1", burst.id));
      if (burst.id == 4'd0) begin
        protocol_check(burst.beats == 2, $sformatf("descriptor read of %0d beats", burst.beats));
      end
      if (check_read_addresses) begin
        protocol_check(expected_read_beats.exists(burst.addr
                       ) && expected_read_beats[burst.addr] == burst.beats, $sformatf(
                       "read of %0d beats at 0x%0h (ID %0d) is no descriptor or channel row part",
                       burst.beats,
                       burst.addr,
                       burst.id
                       ));
      end
      if (((burst.addr + 32 * burst.beats) & 64'hfff) == 0)
        msv_tb_report::hit("read_burst_ends_at_4k");
      if (burst.resp != RESP_OKAY) msv_tb_report::hit("read_error_response");
      if (trace_reads) begin
        $display("[%0d] AR ID %0d at 0x%0h, %0d beats, ready in cycle %0d, %0d reads outstanding",
                 cycle, burst.id, burst.addr, burst.beats, burst.ready_cycle, reads_outstanding);
      end
      pending_reads.push_back(burst);
      reads_outstanding++;
      if (reads_outstanding == 16) msv_tb_report::hit("reads_outstanding_16");
      read_bursts++;
      if (reads_outstanding > reads_outstanding_peak) reads_outstanding_peak = reads_outstanding;
      protocol_check(reads_outstanding <= 16, $sformatf("%0d reads outstanding", reads_outstanding
                     ));
    end
  endfunction

  task drive_read_address();
    ar_ready_driven = chance(knobs.ar_ready_percent);
    vif.cb.arready <= ar_ready_driven;
  endtask

  // Read data channel
  function void sample_read_data();
    if (!r_valid_driven) return;
    if (vif.cb.rready !== 1'b1) begin
      if (cycles_out_of_reset > 3) protocol_check(1'b0, "RREADY low with RVALID high");
      return;
    end
    if (current_read.resp != RESP_OKAY && current_read.beat == 0) begin
      log_error(0, current_read.addr, current_read.beats, current_read.resp);
    end
    if (last_beat_burst != null && last_beat_burst != current_read &&
        last_beat_burst.beat != 0 && last_beat_burst.beat < last_beat_burst.beats) begin
      if (trace_reads) $display("[%0d] R ID %0d beat between beats of ID %0d", cycle,
                                current_read.id, last_beat_burst.id);
      read_interleaves++;
      msv_tb_report::hit("read_interleave");
    end
    if (trace_reads > 1) $display("[%0d] R ID %0d beat %0d of 0x%0h", cycle, current_read.id,
                                  current_read.beat, current_read.addr);
    last_beat_burst = current_read;
    current_read.beat++;
    r_valid_driven = 0;
    if (current_read.beat == current_read.beats) begin
      foreach (pending_reads[i]) begin
        if (pending_reads[i] == current_read) begin
          pending_reads.delete(i);
          break;
        end
      end
      reads_outstanding--;
      current_read = null;
    end
  endfunction

  function void log_error(bit is_write, longint unsigned addr, int beats, bit [1:0] resp);
    msv_tb_error_event event_entry;
    event_entry = new();
    event_entry.cycle = cycle;
    event_entry.timebase = timebase_now;
    event_entry.is_write = is_write;
    event_entry.addr = addr;
    event_entry.beats = beats;
    event_entry.resp = resp;
    if (error_events.size() > 0 && error_events[$].cycle == cycle &&
        error_events[$].is_write != is_write) begin
      paired_errors++;
      paired_error_cycle = cycle;
    end
    error_events.push_back(event_entry);
  endfunction

  // With pair_errors, the first error beat of a read and an error write response wait for each
  // other, so the master sees both in one cycle
  msv_tb_read_burst pair_read;
  bit pair_release;
  bit hold_read_error;
  bit hold_write_error;

  function void decide_pair();
    msv_tb_read_burst candidates[$];
    bit [15:0] seen_ids;
    bit write_ready;
    pair_read = null;
    pair_release = 0;
    hold_read_error = 0;
    hold_write_error = 0;
    if (!knobs.pair_errors) return;
    seen_ids = '0;
    foreach (pending_reads[i]) begin
      if (!seen_ids[pending_reads[i].id]) begin
        seen_ids[pending_reads[i].id] = 1'b1;
        if (pending_reads[i].resp != RESP_OKAY && pending_reads[i].beat == 0 &&
            read_ready(pending_reads[i]) && pair_read == null)
          pair_read = pending_reads[i];
      end
    end
    if (r_valid_driven) pair_read = null;
    write_ready = !b_valid_driven && responses.size() > 0 && responses[0].resp != RESP_OKAY &&
        responses[0].ready_cycle <= cycle;
    if (pair_read != null && write_ready) begin
      pair_release = 1;
    end else if (pair_read == null && !write_ready) begin
      pair_wait_start = cycle;
    end else if (cycle - pair_wait_start <= longint'(knobs.pair_timeout)) begin
      hold_read_error  = pair_read != null;
      hold_write_error = write_ready;
    end
  endfunction

  // Oldest burst of each ID that may return data now, in arrival order
  function msv_tb_read_burst pick_read();
    msv_tb_read_burst candidates[$];
    bit [15:0] seen_ids;
    seen_ids = '0;
    foreach (pending_reads[i]) begin
      if (!seen_ids[pending_reads[i].id]) begin
        seen_ids[pending_reads[i].id] = 1'b1;
        if (read_ready(pending_reads[i])) candidates.push_back(pending_reads[i]);
      end
    end
    if (hold_read_error) begin
      foreach (candidates[i]) begin
        if (candidates[i] == pair_read) begin
          candidates.delete(i);
          break;
        end
      end
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // Oldest burst of another ID that may return data now
  function msv_tb_read_burst pick_other_id(bit [3:0] id);
    bit [15:0] seen_ids;
    seen_ids = '0;
    foreach (pending_reads[i]) begin
      if (!seen_ids[pending_reads[i].id]) begin
        seen_ids[pending_reads[i].id] = 1'b1;
        if (pending_reads[i].id != id && read_ready(pending_reads[i]) &&
            !(hold_read_error && pending_reads[i] == pair_read))
          return pending_reads[i];
      end
    end
    return null;
  endfunction

  task drive_read_data();
    msv_tb_read_burst burst;
    if (r_valid_driven) return;
    burst = current_read;
    if (burst == null || chance(knobs.read_interleave_percent)) begin
      msv_tb_read_burst other;
      other = pick_read();
      if (other != null) burst = other;
    end
    if (knobs.read_switch_percent > 0 && current_read != null && current_read.beat > 0 &&
        chance(knobs.read_switch_percent)) begin
      msv_tb_read_burst other;
      other = pick_other_id(current_read.id);
      if (other != null) burst = other;
    end
    if (hold_read_error && burst == pair_read) burst = null;
    if (pair_release) burst = pair_read;
    if (burst == null || !read_ready(burst) ||
        (!pair_release && !chance(knobs.r_valid_percent))) begin
      vif.cb.rvalid <= 1'b0;
      return;
    end
    current_read   = burst;
    r_valid_driven = 1;
    vif.cb.rvalid <= 1'b1;
    vif.cb.rid <= burst.id;
    vif.cb.rresp <= burst.resp;
    vif.cb.rlast <= (burst.beat == burst.beats - 1);
    vif.cb.rdata <= (burst.resp == RESP_OKAY) ? beat_data(
        (burst.addr >> 5) + burst.beat
    ) : {8{32'hDEAD_BEEF}};
  endtask

  // Write address and data channels
  function void sample_write_address();
    bit [80:0] payload;
    payload = {vif.cb.awid, vif.cb.awaddr, vif.cb.awlen, vif.cb.awsize, vif.cb.awburst};
    if (aw_waiting) begin
      protocol_check(vif.cb.awvalid === 1'b1 && payload == aw_payload,
                     "AW dropped or changed before AWREADY");
    end
    aw_waiting = 0;
    if (vif.cb.awvalid !== 1'b1) return;
    if (!aw_ready_driven) begin
      aw_waiting = 1;
      aw_payload = payload;
      return;
    end
    begin
      msv_tb_write_burst burst;
      burst = new();
      burst.id = vif.cb.awid;
      burst.addr = vif.cb.awaddr;
      burst.beats = int'(vif.cb.awlen) + 1;
      burst.aw_cycle = cycle;
      burst.resp = error_response(burst.addr, burst.beats, 1);
      check_attributes("AW", vif.cb.awburst, vif.cb.awsize, vif.cb.awlock, vif.cb.awcache,
                       vif.cb.awprot, vif.cb.awqos, burst.addr, burst.beats);
      protocol_check(burst.id == 4'd0, $sformatf("AW ID %0d", burst.id));
      protocol_check(burst.beats <= 16, $sformatf("write burst of %0d beats", burst.beats));
      if (((burst.addr + 32 * burst.beats) & 64'hfff) == 0)
        msv_tb_report::hit("write_burst_ends_at_4k");
      if (burst.resp != RESP_OKAY) msv_tb_report::hit("write_error_response");
      if (burst.beats == 16) msv_tb_report::hit("write_burst_16_beats");
      write_addresses.push_back(burst);
      write_bursts++;
      if (write_bursts - write_responses > writes_outstanding_peak)
        writes_outstanding_peak = write_bursts - write_responses;
      if (write_bursts - write_responses > 32) msv_tb_report::hit("writes_outstanding_over_32");
    end
  endfunction

  function void sample_write_data();
    bit [288:0] payload;
    payload = {vif.cb.wdata, vif.cb.wstrb, vif.cb.wlast};
    if (w_waiting) begin
      protocol_check(vif.cb.wvalid === 1'b1 && payload == w_payload,
                     "W dropped or changed before WREADY");
    end
    w_waiting = 0;
    if (vif.cb.wvalid !== 1'b1) return;
    if (!w_ready_driven) begin
      w_waiting = 1;
      w_payload = payload;
      return;
    end
    w_gap_left = knobs.w_beat_gap;
    write_beat_data.push_back(vif.cb.wdata);
    write_beat_strobe.push_back(vif.cb.wstrb);
    write_beat_last.push_back(vif.cb.wlast);
  endfunction

  // Beats meet their addresses in order
  function void apply_write_beats();
    while (write_addresses.size() > 0 && write_beat_data.size() > 0) begin
      msv_tb_write_burst burst;
      longint unsigned index;
      bit [255:0] beat;
      bit [31:0] strobe;
      bit last;
      int beat_owner;
      burst  = write_addresses[0];
      beat   = write_beat_data.pop_front();
      strobe = write_beat_strobe.pop_front();
      last   = write_beat_last.pop_front();
      index  = (burst.addr >> 5) + longint'(burst.beat);
      protocol_check(
          last == (burst.beat == burst.beats - 1), $sformatf(
          "WLAST %0d on beat %0d of %0d at 0x%0h", last, burst.beat, burst.beats, burst.addr));
      if (strobe != '0 && strobe != '1) msv_tb_report::hit("write_partial_strobe");

      // Beats with every strobe low still belong to their export, and so do their responses
      if (burst.beat == 0) burst.first_beat_cycle = cycle;
      beat_owner = owner.exists(index) ? owner[index] : -1;
      if (beat_owner >= 0) begin
        bit found = 0;
        foreach (burst.owners[i]) if (burst.owners[i] == beat_owner) found = 1;
        if (!found) burst.owners.push_back(beat_owner);
      end
      if (strobe != '0) begin
        bit [31:0] allowed;
        allowed = permitted.exists(index) ? permitted[index] : '0;
        protocol_check((strobe & ~allowed) == '0, $sformatf(
                       "write to bytes %08h of beat 0x%0h outside every export and record (allowed %08h)",
                       strobe & ~allowed,
                       index << 5,
                       allowed
                       ));
        if (burst.resp == RESP_OKAY) begin
          bit [255:0] merged;
          merged = beat_data(index);
          for (int i = 0; i < 32; i++) begin
            if (strobe[i]) merged[8*i+:8] = beat[8*i+:8];
          end
          data[index] = merged;
          if (!written.exists(index)) written[index] = '0;
          written[index] |= strobe;
        end
        last_write_resp[index] = burst.resp;
      end
      burst.beat++;
      if (burst.beat == burst.beats) begin
        void'(write_addresses.pop_front());
        burst.last_beat_cycle = cycle;
        burst.ready_cycle = cycle + longint'(write_latency(burst));
        if (write_latency_at.exists(burst.addr))
          burst.ready_cycle = cycle + longint'(write_latency_at[burst.addr]);
        responses.push_back(burst);
      end
    end
  endfunction

  function int write_latency(msv_tb_write_burst burst);
    foreach (burst.owners[i]) begin
      if (knobs.owner_write_latency.exists(burst.owners[i]))
        return knobs.owner_write_latency[burst.owners[i]];
    end
    return $urandom_range(knobs.write_latency_min, knobs.write_latency_max);
  endfunction

  task drive_write_channels();
    aw_ready_driven = chance(knobs.aw_ready_percent);
    w_ready_driven  = chance(knobs.w_ready_percent) && w_gap_left == 0;
    if (w_gap_left > 0) w_gap_left--;
    vif.cb.awready <= aw_ready_driven;
    vif.cb.wready  <= w_ready_driven;
  endtask

  // Write response channel, in order
  function void sample_write_response();
    msv_tb_write_burst burst;
    if (!b_valid_driven) return;
    if (vif.cb.bready !== 1'b1) begin
      if (cycles_out_of_reset > 3) protocol_check(1'b0, "BREADY low with BVALID high");
      return;
    end
    burst = responses.pop_front();
    b_valid_driven = 0;
    write_responses++;
    burst.b_cycle = cycle;
    if (log_writes) write_log.push_back(burst);
    if (cycle - burst.last_beat_cycle > write_response_latency_max)
      write_response_latency_max = cycle - burst.last_beat_cycle;
    if (burst.resp != RESP_OKAY) log_error(1, burst.addr, burst.beats, burst.resp);
    foreach (burst.owners[i]) begin
      int key;
      key = burst.owners[i];
      if (!owner_b_count.exists(key)) begin
        owner_b_count[key] = 0;
        owner_b_error[key] = 0;
        owner_last_b_timebase[key] = 0;
      end
      owner_b_count[key]++;
      owner_last_b_timebase[key] = timebase_now;
      owner_last_b_cycle[key] = cycle;
      if (burst.resp != RESP_OKAY) owner_b_error[key] = 1;
    end
  endfunction

  task drive_write_response();
    if (b_valid_driven) return;
    if (responses.size() == 0 || responses[0].ready_cycle > cycle || hold_write_error ||
        (!pair_release && !chance(knobs.b_valid_percent))) begin
      vif.cb.bvalid <= 1'b0;
      return;
    end
    b_valid_driven = 1;
    vif.cb.bvalid <= 1'b1;
    vif.cb.bid <= responses[0].id;
    vif.cb.bresp <= responses[0].resp;
  endtask
endclass
