// Top-level tests of the coded transmit beamformer.
`timescale 1ns / 1ps
package npa_txc_tb_tests_pkg;
  import npa_txc_model_dpi_pkg::*;
  import npa_txc_regs_pkg::*;
  import npa_txc_tb_env_pkg::*;

  class npa_txc_tests extends npa_txc_env;

    // Law of the next write_law call, one entry per element
    int law_delay[MaxNch];
    int law_weight[MaxNch];
    int law_wave[MaxNch];

    // Settings the tests have written
    int en_lead;
    int en_tail;
    bit align;
    int desc_row[16];
    int desc_length[16];

    function new(virtual npa_txc_tb_if vif, string test_name, int seed, int nch, int dac_w,
                 int wave_depth, int nwave, int nlaw, int cps);
      super.new(vif, test_name, seed, nch, dac_w, wave_depth, nwave, nlaw, cps);
      align = 1'b1;
      for (int w = 0; w < 16; w++) begin
        desc_row[w] = 0;
        desc_length[w] = wave_depth;
      end
    endfunction

    task run();
      case (test_name)
        "t_txc_regs": t_txc_regs();
        "t_txc_data_ports": t_txc_data_ports();
        "t_txc_single": t_txc_single();
        "t_txc_continuous": t_txc_continuous();
        "t_txc_golay": t_txc_golay();
        "t_txc_random": t_txc_random();
        "t_txc_backpressure": t_txc_backpressure();
        "t_txc_errors": t_txc_errors();
        "t_txc_overrun": t_txc_overrun();
        "t_txc_watchdog": t_txc_watchdog();
        "t_txc_wdog_trigger": t_txc_wdog_trigger();
        "t_txc_held_arm": t_txc_held_arm();
        "t_txc_bank_skip": t_txc_bank_skip();
        "t_txc_law_in_use": t_txc_law_in_use();
        "t_txc_wave_armed": t_txc_wave_armed();
        "t_txc_reset_alone": t_txc_reset_alone();
        "t_txc_reset_traffic": t_txc_reset_traffic();
        "t_txc_reset_first": t_txc_reset_first();
        "t_txc_random_init": t_txc_random_init();
        "t_txc_abort_setup": t_txc_stop_in(0, 1'b0);
        "t_txc_abort_wait": t_txc_stop_in(1, 1'b0);
        "t_txc_abort_play": t_txc_stop_in(2, 1'b0);
        "t_txc_reset_setup": t_txc_stop_in(0, 1'b1);
        "t_txc_reset_wait": t_txc_stop_in(1, 1'b1);
        "t_txc_reset_play": t_txc_stop_in(2, 1'b1);
        "t_txc_abort_quiet": t_txc_abort_quiet();
        "t_txc_max_delay": t_txc_max_delay();
        "t_txc_phase15": t_txc_phase15();
        "t_txc_one_sample": t_txc_one_sample();
        "t_txc_weights": t_txc_weights();
        "t_txc_overshoot": t_txc_overshoot();
        "t_txc_short_shot": t_txc_short_shot();
        "t_txc_trig_at_end": t_txc_trig_at_end();
        "t_txc_trig_after_arm": t_txc_trig_after_arm();
        "t_txc_swap_mid": t_txc_swap_mid();
        "t_txc_en_edges": t_txc_en_edges();
        "t_txc_meet": t_txc_meet();
        "t_txc_stop_edges": t_txc_stop_edges();
        "t_txc_throughput": t_txc_throughput();
        "t_txc_law_readback": t_txc_law_readback();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
      finish();
    endtask

    // COMMON STEPS
    task bring_up();
      strobe_run = 1'b1;
      reset_block();
      wait_cycles(4);
    endtask

    function int full_scale();
      return (1 << (dac_w - 1)) - 1;
    endfunction

    function int t_fetch();
      return npa_txc_model_constant(model, "T_FETCH");
    endfunction

    // Rows of four samples from row first_row, of one element or of all (element -1)
    task write_wave(int element, int first_row, int samples[$]);
      int unsigned address;
      while (samples.size() % 4 != 0) samples.push_back(0);
      address = 2 * first_row;
      if (element < 0) address |= WaveBroadcast;
      else address |= element << 16;
      wr(RegWaveAddr, address);
      for (int n = 0; n < samples.size(); n += 2) begin
        wr(RegWaveData, (samples[n] & 'hFFFF) | (samples[n+1] & 'hFFFF) << 16);
      end
    endtask

    // A band-limited random waveform of the given length and peak
    function void random_samples(int length, int peak, ref int samples[$]);
      real phase;
      real step;
      samples.delete();
      phase = real'($urandom_range(1000)) / 159.0;
      step = 0.05 + real'($urandom_range(300)) / 1000.0;
      for (int n = 0; n < length; n++) begin
        real envelope;
        envelope = length > 1 ? $sin(3.14159265 * (real'(n) + 0.5) / real'(length)) : 1.0;
        samples.push_back(int'(real'(peak) * envelope * $sin(phase + step * real'(n))));
      end
    endfunction

    task set_desc(int w, int row, int length);
      wr(RegDesc + 4 * w, length | row << 16);
      desc_row[w] = row;
      desc_length[w] = length;
    endtask

    // One waveform per descriptor, each in its own rows, common to every element,
    // and the first rows of a few elements overwritten with their own samples
    task load_waveforms(int length, int peak, int own_elements = 4);
      int region;
      int samples[$];
      region = wave_depth / nwave;
      if (length > region) length = region;
      for (int w = 0; w < nwave; w++) begin
        random_samples(length, peak, samples);
        write_wave(-1, w * region / 4, samples);
        set_desc(w, w * region / 4, length);
      end
      for (int e = 0; e < own_elements && e < nch; e++) begin
        random_samples(length < 8 ? length : 8, peak, samples);
        write_wave(e, 0, samples);
      end
    endtask

    task write_law(int law);
      wr(RegLawAddr, law << 8);
      for (int e = 0; e < nch; e++) wr(RegLawData, law_word(law_delay[e], law_weight[e], law_wave[e]));
    endtask

    // Random delays up to max_delay16, weights with some silent elements, any waveform index
    function void random_law(int max_delay16, int silent_percent = 10);
      for (int e = 0; e < nch; e++) begin
        law_delay[e] = $urandom_range(max_delay16);
        law_weight[e] = $urandom_range(99) < silent_percent ? 0 : int'($urandom_range(2046)) - 1023;
        law_wave[e] = $urandom_range(15);
      end
    endfunction

    // A steered law: delays along a line, a Hann-like taper of weights
    function void steered_law(int slope16, int base16);
      for (int e = 0; e < nch; e++) begin
        int delay;
        delay = base16 + slope16 * (slope16 >= 0 ? e : e - (nch - 1));
        law_delay[e] = delay < 0 ? 0 : delay;
        law_weight[e] = 300 + 723 * e * (nch - 1 - e) * 4 / ((nch - 1) * (nch - 1));
        law_wave[e] = 0;
      end
    endfunction

    task write_seq(int table_sel, int entry, int law, int select);
      wr(RegSeqAddr, entry | table_sel << 16);
      wr(RegSeqData, law | select << 8);
    endtask

    task set_sweep(int table_sel, int banks, int seq_len);
      wr(RegSweepNext, sweep_word(table_sel, banks, seq_len));
    endtask

    task set_shot(bit align_value, int lead, int tail, int unsigned period = 0);
      wr(RegAlign, align_value);
      wr(RegEnLead, lead);
      wr(RegEnTail, tail);
      wr(RegPrfPeriod, period);
      align = align_value;
      en_lead = lead;
      en_tail = tail;
    endtask

    task command(int unsigned bits);
      wr(RegCmd, bits);
    endtask

    // Every status, error, interrupt and counter register, each compared with the model
    task check_registers();
      int unsigned regs[$];
      regs = '{RegStatus, RegErr, RegIrqStatus, RegCntShots, RegCntOverrun, RegCntSweeps,
               RegCntSkipped, RegCntClipped, RegSweepActive};
      foreach (regs[n]) rd_check(regs[n]);
    endtask

    task expect_cover(string name);
      if (!cover_count.exists(name)) fail($sformatf("cover point %s not reached", name));
    endtask

    task expect_bits(int unsigned addr, int unsigned mask, int unsigned value, string what);
      int unsigned data;
      rd(addr, data);
      if ((data & mask) != value) fail($sformatf("%s: read %h gave %h, expected %h under %h", what, addr, data, value, mask));
    endtask

    // Shots fired by the external trigger, one each time the block is ready for it
    task ext_shots(int count, longint limit = 400_000);
      repeat (count) begin
        longint deadline;
        deadline = cycle + limit;
        while (npa_txc_model_busy(model) != 0 || npa_txc_model_next_ready(model) == 0) begin
          @(posedge vif.clk);
          if (npa_txc_model_armed(model) == 0) return;
          if (cycle > deadline) begin
            fail("the block never became ready for the next trigger");
            return;
          end
        end
        ext_trigger(2);
        wait_cycles(4);
      end
    endtask

    // A sweep of entries over a set of laws in bank A (and B), common to several tests
    task prepare_sweep(int laws, int entries, int max_delay16, int wave_length, bit both_banks = 1'b0,
                       int table_sel = 0);
      load_waveforms(wave_length, full_scale() * 3 / 4);
      for (int n = 0; n < laws; n++) begin
        int law;
        law = both_banks && n % 2 == 1 ? nlaw / 2 + n / 2 : n;
        random_law(max_delay16);
        write_law(law);
      end
      for (int n = 0; n < entries; n++) begin
        int pick;
        pick = $urandom_range(laws - 1);
        write_seq(table_sel, n, both_banks && pick % 2 == 1 ? nlaw / 2 + pick / 2 : pick, $urandom_range(15));
      end
      set_sweep(table_sel, both_banks ? BankA | BankB : BankA, entries);
      command(CmdCommit | CmdSwap);
      wait_cycles(2);
    endtask

    `include "npa_txc_tests_sweeps.svh"
    `include "npa_txc_tests_errors.svh"
    `include "npa_txc_tests_reset.svh"
    `include "npa_txc_tests_corner.svh"
    `include "npa_txc_tests_signoff.svh"
  endclass

endpackage
