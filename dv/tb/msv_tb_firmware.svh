// Firmware helpers: rings, descriptors, doorbells, completions and interrupts

class msv_tb_ring_state;
  bit enabled;
  longint unsigned dring_base;
  int dring_size;
  int dring_tail;
  longint unsigned cring_base;
  int cring_size;
  int cring_tail;
  bit phase;
  int records_read;
  bit manual;
endclass

class msv_tb_firmware;
  msv_tb_apb_driver apb;
  msv_tb_axi_memory memory;
  msv_tb_scoreboard scoreboard;
  msv_tb_ring_state rings[4];

  longint unsigned next_address;
  int poll_gap_max = 40;
  bit polling;
  bit [7:0] irq_seen;
  int irq_events;
  std::semaphore service_lock;

  function new(msv_tb_apb_driver apb, msv_tb_axi_memory memory, msv_tb_scoreboard scoreboard);
    this.apb = apb;
    this.memory = memory;
    this.scoreboard = scoreboard;
    foreach (rings[r]) rings[r] = new();
    service_lock = new(1);
    // 64-bit addresses, well above 4 GB
    next_address = 64'h0000_0040_0000_0000 + 64'({$urandom_range(0, 255), 20'h0});
  endfunction

  // Fresh memory, with a random gap so bursts land at varied 4 KB offsets
  function longint unsigned allocate(longint unsigned size, int align = 32);
    longint unsigned base;
    next_address += 32 * $urandom_range(0, 40);
    base = (next_address + align - 1) / align * align;
    next_address = base + size;
    return base;
  endfunction

  function void reset_state();
    foreach (rings[r]) begin
      rings[r].enabled = 0;
      rings[r].dring_tail = 0;
      rings[r].cring_tail = 0;
    end
  endfunction

  task setup_ring(int ring, int dring_size, int cring_size);
    msv_tb_ring_state state;
    state = rings[ring];
    state.dring_size = dring_size;
    state.cring_size = cring_size;
    state.dring_base = allocate(64 * dring_size, 64);
    state.cring_base = allocate(64 * cring_size, 64);
    for (int i = 0; i < dring_size; i++) memory.expected_read_beats[state.dring_base+64*i] = 2;
    state.dring_tail = 0;
    state.cring_tail = 0;
    state.phase = 1;
    memory.permit(state.cring_base, 64 * cring_size, 1_000_000 + ring);
    apb.write(ring_reg(ring, RING_CTRL), 0);
    apb.write(ring_reg(ring, RING_DRING_BASE_LO), state.dring_base[31:0]);
    apb.write(ring_reg(ring, RING_DRING_BASE_HI), state.dring_base[63:32]);
    apb.write(ring_reg(ring, RING_DRING_SIZE), dring_size);
    apb.write(ring_reg(ring, RING_DRING_HEAD), 0);
    apb.write(ring_reg(ring, RING_DRING_TAIL), 0);
    apb.write(ring_reg(ring, RING_CRING_BASE_LO), state.cring_base[31:0]);
    apb.write(ring_reg(ring, RING_CRING_BASE_HI), state.cring_base[63:32]);
    apb.write(ring_reg(ring, RING_CRING_SIZE), cring_size);
    apb.write(ring_reg(ring, RING_CRING_HEAD), 0);
    apb.write(ring_reg(ring, RING_CRING_TAIL), 0);
    apb.write(ring_reg(ring, RING_CTRL), 1);
    state.enabled = 1;
  endtask

  // Channel and export placement
  function void place(msv_tb_job job);
    int unsigned row_bytes;
    row_bytes = ((4 * job.k + 31) / 32) * 32;
    job.in_stride = row_bytes + 32 * job.stride_extra_beats;
    job.in_addr = allocate(longint'(job.in_stride) * job.m);
    job.gram_addr = allocate(8 * job.k * (job.k + 1) / 2 + 32);
    job.sv_addr = allocate(256 + 32 * job.k_quads() * job.t);
    job.u_stride = ((job.u_column_bytes() + 31) / 32) * 32 + 32 * $urandom_range(0, 1);
    job.u_addr = allocate((job.u_int16 ? 32 : 0) + longint'(job.u_stride) * job.t);
  endfunction

  function void write_channel(msv_tb_job job);
    for (int row = 0; row < job.m; row++) begin
      memory.expect_row(job.in_addr + longint'(job.in_stride) * row, (job.k + 7) / 8);
    end
    for (int row = 0; row < job.m; row++) begin
      for (int column = 0; column < job.k; column++) begin
        memory.write_word32(job.in_addr + longint'(job.in_stride) * row + 4 * column, job.sample(
                            row, column));
      end
    end
  endfunction

  function void write_descriptor(msv_tb_job job, int index);
    bit [63:0] words[8];
    job.pack(words);
    for (int i = 0; i < 8; i++) begin
      memory.write_word64(rings[job.ring].dring_base + 64 * index + 8 * i, words[i]);
    end
  endfunction

  // Descriptors and channels first, then one doorbell per ring
  task post(msv_tb_job jobs[$]);
    bit [3:0] touched;
    touched = '0;
    foreach (jobs[i]) begin
      msv_tb_ring_state state;
      state = rings[jobs[i].ring];
      wait_ring_space(jobs[i].ring);
      write_channel(jobs[i]);
      write_descriptor(jobs[i], state.dring_tail);
      scoreboard.add(jobs[i]);
      state.dring_tail = (state.dring_tail + 1) % state.dring_size;
      touched[jobs[i].ring] = 1'b1;
    end
    for (int ring = 0; ring < 4; ring++) begin
      if (touched[ring]) doorbell(ring);
    end
  endtask

  // Jobs in list order, each with its own doorbell, and never more than slots jobs without a
  // record. A descriptor that waits for a job slot is not a head, so a later job of another
  // ring could otherwise be admitted ahead of it.
  task post_in_order(msv_tb_job jobs[$], int slots = msv_pkg::JOB_SLOTS);
    foreach (jobs[i]) begin
      while (scoreboard.outstanding() >= slots) @(apb.vif.cb);
      post_one(jobs[i]);
    end
  endtask

  task post_one(msv_tb_job job);
    msv_tb_job jobs[$];
    jobs.push_back(job);
    post(jobs);
  endtask

  task doorbell(int ring);
    apb.write(ring_reg(ring, RING_DRING_TAIL), rings[ring].dring_tail);
  endtask

  task wait_ring_space(int ring);
    bit [31:0] head;
    msv_tb_ring_state state;
    state = rings[ring];
    forever begin
      apb.read(ring_reg(ring, RING_DRING_HEAD), head);
      if ((state.dring_tail + 1) % state.dring_size != int'(head)) break;
      doorbell(ring);
      repeat (50) @(apb.vif.cb);
    end
  endtask

  // Read every record between the tail and CRING_HEAD
  task service_ring(int ring);
    bit [31:0] head;
    msv_tb_ring_state state;
    state = rings[ring];
    if (!state.enabled && state.cring_size == 0) return;
    service_lock.get(1);
    apb.read(ring_reg(ring, RING_CRING_HEAD), head);
    if (int'(head) == state.cring_tail) begin
      service_lock.put(1);
      return;
    end
    msv_tb_report::check(int'(head) < state.cring_size, $sformatf(
                         "ring %0d: CRING_HEAD %0d beyond the ring", ring, head));
    while (state.cring_tail != int'(head) && int'(head) < state.cring_size) begin
      bit [63:0] words[8];
      longint unsigned slot;
      int bytes;
      bit lost;
      slot  = state.cring_base + 64 * state.cring_tail;
      bytes = memory.count_written(slot, 64);
      lost  = 0;
      if (bytes != 64) begin
        lost = memory.last_write_resp.exists(slot >> 5) && memory.last_write_resp[slot>>5] != 0;
        msv_tb_report::check(lost, $sformatf(
                             "ring %0d: CRING_HEAD passed record %0d with %0d of 64 bytes written",
                             ring,
                             state.cring_tail,
                             bytes
                             ));
      end
      for (int i = 0; i < 8; i++) words[i] = memory.read_word64(slot + 8 * i);
      scoreboard.on_record(ring, words, state.phase, lost);
      memory.clear_written(slot, 64);
      memory.last_write_resp.delete(slot >> 5);
      memory.last_write_resp.delete((slot >> 5) + 1);
      state.cring_tail = (state.cring_tail + 1) % state.cring_size;
      if (state.cring_tail == 0) state.phase = !state.phase;
      state.records_read++;
    end
    apb.write(ring_reg(ring, RING_CRING_TAIL), state.cring_tail);
    service_lock.put(1);
  endtask

  int poll_generation;

  task poll();
    int generation;
    poll_generation++;
    generation = poll_generation;
    polling = 1;
    while (polling && generation == poll_generation) begin
      for (int ring = 0; ring < 4; ring++) begin
        if (rings[ring].enabled && polling && !rings[ring].manual) service_ring(ring);
      end
      repeat ($urandom_range(1, poll_gap_max)) @(apb.vif.cb);
    end
  endtask

  // Stops polling and waits for the APB access in progress
  task stop_polling();
    polling = 0;
    poll_generation++;
    apb.bus.get(1);
    apb.bus.put(1);
  endtask

  // Interrupt service: read and clear the status, then collect records
  task serve_interrupts(virtual msv_tb_sys_if sys);
    forever begin
      bit [31:0] status;
      @(sys.cb);
      if (sys.cb.irq !== 1'b1 || !polling) continue;
      apb.read(REG_IRQ_STATUS, status);
      msv_tb_report::check(status != 0, "irq high with IRQ_STATUS zero");
      irq_seen |= status[7:0];
      irq_events++;
      if (status != 0) apb.write(REG_IRQ_STATUS, status);
      if (status[IRQ_JOB_DONE]) begin
        for (int ring = 0; ring < 4; ring++) begin
          if (rings[ring].enabled && !rings[ring].manual) service_ring(ring);
        end
      end
      repeat (3) @(sys.cb);
    end
  endtask
endclass
