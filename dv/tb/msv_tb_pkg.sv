// Classes of the msv_top testbench
package msv_tb_pkg;

  `include "msv_model_dpi.svh"
  `include "msv_tb_regs.svh"
  `include "msv_tb_report.svh"
  `include "msv_tb_axi_memory.svh"
  `include "msv_tb_apb_driver.svh"
  `include "msv_tb_time_generator.svh"
  `include "msv_tb_job.svh"
  `include "msv_tb_schedule.svh"
  `include "msv_tb_scoreboard.svh"
  `include "msv_tb_firmware.svh"
  `include "msv_tb_env.svh"
  `include "msv_tb_tests.svh"
  `include "msv_tb_tests_ctrl.svh"
  `include "msv_tb_tests_wport.svh"
  `include "msv_tb_tests_padding.svh"
  `include "msv_tb_tests_drain.svh"
  `include "msv_tb_tests_errors.svh"

  function automatic msv_tb_test create_test(string name, msv_tb_env env);
    msv_tb_test_single single;
    msv_tb_test_back_to_back back_to_back;
    msv_tb_test_out_masks out_masks;
    msv_tb_test_large_then_small large_then_small;
    msv_tb_test_backpressure backpressure;
    msv_tb_test_reset_traffic reset_traffic;
    msv_tb_test_degenerate degenerate;
    msv_tb_test_param_error param_error;
    msv_tb_test_release_busy release_busy;
    msv_tb_test_late_input late_input;
    msv_tb_test_rings rings;
    msv_tb_test_slot_release slot_release;
    msv_tb_test_timebase_jump timebase_jump;
    msv_tb_test_bus_errors bus_errors;
    msv_tb_test_registers registers;
    msv_tb_test_s1_conflict s1_conflict;
    msv_tb_test_s2_drain s2_drain;
    msv_tb_test_s3_late_rows s3_late_rows;
    msv_tb_test_s4_cring_full s4_cring_full;
    msv_tb_test_s5_zero_sigma s5_zero_sigma;
    msv_tb_test_s6_slot_jump s6_slot_jump;
    msv_tb_test_concurrent_clear concurrent_clear;
    msv_tb_test_latency latency;
    msv_tb_test_large_k large_k;
    msv_tb_test_m128_stream m128_stream;
    msv_tb_test_slow_writes slow_writes;
    msv_tb_test_random random;
    msv_tb_test_corners corners;
    msv_tb_test_u_int16 u_int16;
    msv_tb_test_mixed_iters mixed_iters;
    case (name)
      "single": begin
        single = new(env);
        return single;
      end
      "back_to_back": begin
        back_to_back = new(env);
        return back_to_back;
      end
      "out_masks": begin
        out_masks = new(env);
        return out_masks;
      end
      "large_then_small": begin
        large_then_small = new(env);
        return large_then_small;
      end
      "large_then_small_k32": begin
        large_then_small = new(env);
        large_then_small.k_large = msv_pkg::K_MAX;
        return large_then_small;
      end
      "backpressure": begin
        backpressure = new(env);
        return backpressure;
      end
      "reset_traffic": begin
        reset_traffic = new(env);
        return reset_traffic;
      end
      "degenerate": begin
        degenerate = new(env);
        return degenerate;
      end
      "param_error": begin
        param_error = new(env);
        return param_error;
      end
      "release_busy": begin
        release_busy = new(env);
        return release_busy;
      end
      "late_input": begin
        late_input = new(env);
        return late_input;
      end
      "rings": begin
        rings = new(env);
        return rings;
      end
      "slot_release": begin
        slot_release = new(env);
        return slot_release;
      end
      "timebase_jump": begin
        timebase_jump = new(env);
        return timebase_jump;
      end
      "bus_errors": begin
        bus_errors = new(env);
        return bus_errors;
      end
      "registers": begin
        registers = new(env);
        return registers;
      end
      "s1_conflict": begin
        s1_conflict = new(env);
        return s1_conflict;
      end
      "s2_drain": begin
        s2_drain = new(env);
        return s2_drain;
      end
      "s3_late_rows": begin
        s3_late_rows = new(env);
        return s3_late_rows;
      end
      "s4_cring_full": begin
        s4_cring_full = new(env);
        return s4_cring_full;
      end
      "s5_zero_sigma": begin
        s5_zero_sigma = new(env);
        return s5_zero_sigma;
      end
      "s6_slot_jump": begin
        s6_slot_jump = new(env);
        return s6_slot_jump;
      end
      "concurrent_clear": begin
        concurrent_clear = new(env);
        return concurrent_clear;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "large_k": begin
        large_k = new(env);
        return large_k;
      end
      "m128_stream": begin
        m128_stream = new(env);
        return m128_stream;
      end
      "slow_writes": begin
        slow_writes = new(env);
        return slow_writes;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "corners": begin
        corners = new(env);
        return corners;
      end
      "u_int16": begin
        u_int16 = new(env);
        return u_int16;
      end
      "mixed_iters": begin
        mixed_iters = new(env);
        return mixed_iters;
      end
      default: return create_error_test(name, env);
    endcase
  endfunction

endpackage
