// Timebase and slot strobe, with injected jumps

class msv_tb_time_generator;
  virtual msv_tb_sys_if sys;

  longint unsigned value;
  longint unsigned seen;
  longint unsigned cycle;
  int strobe_period;
  longint strobe_countdown;

  bit jump_armed;
  longint unsigned jump_after;
  longint signed jump_delta;

  // History, as the block sees it
  longint unsigned strobe_timebase[$];
  longint unsigned jump_expected[$];
  longint unsigned jump_seen[$];
  longint unsigned slot_time;
  int slot_count;

  function new(virtual msv_tb_sys_if sys);
    this.sys = sys;
    strobe_countdown = -1;
  endfunction

  function void start_at(longint unsigned first_value);
    value = first_value;
  endfunction

  // Strobes every period cycles, the first when the timebase reaches first_value
  function void set_strobes(longint unsigned first_value, int period);
    strobe_period = period;
    strobe_countdown = longint'(first_value - value);
  endfunction

  function void stop_strobes();
    strobe_period = 0;
    strobe_countdown = -1;
  endfunction

  // The value after after_value becomes after_value + 1 + delta
  function void schedule_jump(longint unsigned after_value, longint signed delta);
    jump_armed = 1;
    jump_after = after_value;
    jump_delta = delta;
  endfunction

  function void clear_slot_history();
    slot_count = 0;
    slot_time  = 0;
  endfunction

  task run();
    bit strobe;
    bit jumped;
    longint unsigned expected;
    forever begin
      strobe = (strobe_countdown == 0);
      sys.cb.timebase <= value;
      sys.cb.slot_strobe <= strobe;
      @(sys.cb);
      cycle++;
      seen   = value;
      jumped = 0;
      if (cycle > 1 && seen != expected) begin
        jump_expected.push_back(expected);
        jump_seen.push_back(seen);
        jumped = 1;
      end
      if (jumped && !strobe) slot_time += seen - expected;
      if (strobe) begin
        strobe_timebase.push_back(value);
        slot_time = value;
        slot_count++;
      end
      if (strobe_countdown == 0) begin
        strobe_countdown = (strobe_period > 0) ? strobe_period : -1;
      end
      if (strobe_countdown > 0) strobe_countdown--;
      expected = value + 1;
      if (jump_armed && value == jump_after) begin
        value = value + 1 + longint'(jump_delta);
        jump_armed = 0;
      end else begin
        value = value + 1;
      end
    end
  endtask

  task wait_until(longint unsigned target);
    while (seen < target) @(sys.cb);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(sys.cb);
  endtask
endclass
