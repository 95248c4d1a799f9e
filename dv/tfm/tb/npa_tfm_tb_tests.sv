// Top-level tests of the TFM engine.
`timescale 1ns / 1ps
package npa_tfm_tb_tests_pkg;
  import npa_tfm_model_dpi_pkg::*;
  import npa_tfm_tb_env_pkg::*;

  class npa_tfm_tests extends npa_tfm_env;

    function new(virtual npa_tfm_tb_if vif, string test_name, int seed, int nch, int cps, int adc_w,
                 int ascan_depth, int npix_max);
      super.new(vif, test_name, seed, nch, cps, adc_w, ascan_depth, npix_max);
    endfunction

    task run();
      case (test_name)
        "t_tfm_regs": t_tfm_regs();
        "t_tfm_random": t_tfm_random();
        "t_tfm_backpressure": t_tfm_backpressure();
        "t_tfm_errors": t_tfm_errors();
        "t_tfm_overrun": t_tfm_overrun();
        "t_tfm_one_tx": t_tfm_one_tx();
        "t_tfm_stall_last": t_tfm_stall_last();
        "t_tfm_slow_stream": t_tfm_slow_stream();
        "t_tfm_commit_in_frame": t_tfm_commit_in_frame();
        "t_tfm_reset_alone": t_tfm_reset_alone();
        "t_tfm_reset_traffic": t_tfm_reset_traffic();
        "t_tfm_reset_first": t_tfm_reset_first();
        "t_tfm_random_init": t_tfm_random_init();
        "t_tfm_abort_full": t_tfm_abort_full();
        "t_tfm_abort_drop": t_tfm_abort_drop();
        "t_tfm_abort_process": t_tfm_abort_process();
        "t_tfm_abort_last_beat": t_tfm_abort_last_beat();
        "t_tfm_period_narrow": t_tfm_period(1'b0);
        "t_tfm_period_wide": t_tfm_period(1'b1);
        "t_tfm_commit_check": t_tfm_commit_check();
        "t_tfm_full_scale": t_tfm_full_scale();
        "t_tfm_wdog": t_tfm_wdog();
        "t_tfm_read_before": t_tfm_read_corner(0);
        "t_tfm_read_last": t_tfm_read_corner(1);
        "t_tfm_phase_limit": t_tfm_read_corner(2);
        "t_tfm_read_edge": t_tfm_read_corner(3);
        "t_tfm_aperture_empty": t_tfm_aperture(1'b0);
        "t_tfm_aperture_tx": t_tfm_aperture(1'b1);
        "t_tfm_throughput": t_tfm_throughput();
        "t_tfm_commit_frames": t_tfm_commit_frames();
        "t_tfm_commit_trims": t_tfm_commit_trims();
        "t_tfm_disarm_fire": t_tfm_disarm_fire();
        "t_tfm_trigger_period": t_tfm_trigger_period();
        "t_tfm_status_reads": t_tfm_status_reads();
        "t_tfm_clear_on_event": t_tfm_clear_on_event();
        "t_tfm_delay_extremes": t_tfm_delay_extremes();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
      finish();
    endtask

    // COMMON STEPS
    // Reset with the ADC running, a DC offset on every channel and a point reflector.
    task bring_up();
      adc_run = 1'b1;
      for (int c = 0; c < nch; c++) dc_offset[c] = $urandom_range(120) - 60;
      reflector.on = 1'b1;
      reflector.column = 12;
      reflector.row = 4;
      reflector.amplitude = (1 << (adc_w - 1)) / 3;
      reset_block();
      wait_cycles(8);
    endtask

    // A 32 x 8 grid under the middle of the array, trigger every cycle.
    function grid_t small_grid(int transmits);
      grid_t g;
      g = default_grid();
      g.tx_count = transmits;
      g.tx_stride = transmits > 1 ? (nch - 1) / (transmits - 1) : 1;
      if (g.tx_stride > 255) g.tx_stride = 255;
      g.tx_first = (nch - 1 - (transmits - 1) * g.tx_stride) / 2;
      g.nx = 32;
      g.nz = 8;
      g.length = 128;
      g.start = 4;
      g.x_off = ((nch - 1) / 2 - 16) * 1024;
      g.z0 = 16 * 1024;
      g.dx = 1024;
      g.dz = 1024;
      g.aperture = 1024;
      g.out_shift = 4;
      g.shot_period = 1;
      return g;
    endfunction

    task random_tables();
      for (int c = 0; c < nch; c++) begin
        wr(RegRxWeight + 4 * c, 512 + $urandom_range(511));
        wr(RegTxWeight + 4 * c, 512 + $urandom_range(511));
        wr(RegGainTrim + 4 * c, 'h3000 + $urandom_range('h2000));
      end
    endtask

    task configure(grid_t g);
      write_grid(g);
      commit();
    endtask

    // Frames from the internal timer with the stream checked beat by beat.
    task run_frames(int count, bit continuous = 1'b0);
      set_ctrl((continuous ? CtrlContinuous : 0) | ($urandom_range(1) ? CtrlTrigOutEn : 0));
      arm();
      wait_frames(count);
      if (continuous) wr(RegCmd, CmdDisarm);
      drain();
      check_quiet_state();
    endtask

    task expect_status(int unsigned mask, int unsigned value, string what);
      int unsigned status;
      rd(RegStatus, status);
      if ((status & mask) != value) fail($sformatf("%s: STATUS %h, expected %h under %h", what, status, value, mask));
    endtask

    task wait_idle_phase(longint limit = 400_000);
      int unsigned status;
      longint deadline;
      deadline = cycle + limit;
      do begin
        rd(RegStatus, status);
        if (cycle > deadline) begin
          fail("shot never ended");
          return;
        end
      end while ((status & StatusPhase) != 0);
    endtask

    task expect_no_fire(int count_cycles);
      longint count_before;
      count_before = fires;
      wait_cycles(count_cycles);
      if (fires != count_before) fail("an element fired where no shot was expected");
    endtask

    `include "npa_tfm_tests_frames.svh"
    `include "npa_tfm_tests_reset.svh"
    `include "npa_tfm_tests_review.svh"
    `include "npa_tfm_tests_corner.svh"
    `include "npa_tfm_tests_seq.svh"
  endclass

endpackage
