// Top-level tests, each run on a fixed seed.
package npa_tb_tests_pkg;
  timeunit 1ns; timeprecision 1ps;

  import npa_pkg::*;
  import npa_model_dpi_pkg::*;
  import npa_tb_pkg::*;
  import npa_tb_env_pkg::*;

  class npa_tests extends npa_env;

    function new(virtual npa_tb_if vif, string test_name, int seed, int nch, int cps, int nbeam,
                 int adc_w, int dly_depth, int nlaw);
      super.new(vif, test_name, seed, nch, cps, nbeam, adc_w, dly_depth, nlaw);
    endfunction

    // Defined fields of the law header words.
    function int unsigned header_mask(int word);
      case (word)
        4: return 32'hFFFF_0FFF;
        5: return 32'h000F_FFFF;
        6: return 32'h0000_0FFF;
        7: return 32'hFFFF_FFFF;  // spare bits of 0x221C are stored too
        9, 11, 13, 15: return 32'h0003_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    task run();
      bit found;
      found = 1'b1;
      case (test_name)
        "t_regs": t_regs();
        "t_sweep_int": t_sweep_int();
        "t_decim_env": t_decim_env();
        "t_reset_traffic": t_reset_traffic();
        "t_random_init": t_random_init();
        "t_overrun": t_overrun();
        "t_stall": t_stall();
        "t_abort": t_abort();
        "t_skip": t_skip();
        "t_trig_ext": t_trig_ext();
        "t_strobe_err": t_strobe_err();
        default: found = 1'b0;
      endcase
      if (!found) run_sweep_test(test_name, found);
      if (!found) run_echo_test(test_name, found);
      if (!found) run_corner_test(test_name, found);
      if (!found) run_tof_test(test_name, found);
      if (!found) run_regs_test(test_name, found);
      if (!found) run_cover_test(test_name, found);
      if (!found) run_events_test(test_name, found);
      if (!found) run_seq_test(test_name, found);
      if (!found) run_shots_test(test_name, found);
      if (!found) $fatal(1, "[tb] unknown test %s", test_name);
      finish_test();
    endtask

`include "npa_tb_tests_sweep.svh"
`include "npa_tb_tests_echo.svh"
`include "npa_tb_tests_corner.svh"
`include "npa_tb_tests_tof.svh"
`include "npa_tb_tests_regs.svh"
`include "npa_tb_tests_cover.svh"
`include "npa_tb_tests_events.svh"
`include "npa_tb_tests_seq.svh"
`include "npa_tb_tests_shots.svh"


    // Register reset values, access types, clamps, W1C, SLVERR and ordering.
    task t_regs();
      int unsigned data;
      int unsigned expected;
      int unsigned addr;
      int unsigned value;
      int resp_write;
      int resp_read;
      int model_resp;
      int model_data;
      int unsigned read_data;
      int unmapped[$];
      budget = 400000;

      // FIRST CYCLE AFTER RESET
      repeat (3) @(posedge vif.clk);
      axi_jitter = 0;
      release_reset();
      begin
        longint first_cycle;
        first_cycle = edge_cycle() + 1;
        rd_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID in the first cycle after reset");
        if (last_ar_cycle != first_cycle) begin
          npa_log::error($sformatf(
                         "read in the first cycle after reset (%0d) was taken in cycle %0d",
                         first_cycle,
                         last_ar_cycle
                         ));
        end
      end
      adc_run = 1'b1;

      // RESET VALUES
      rd_expect(RegParam0, nch | (cps << 8) | (nbeam << 12) | (adc_w << 16), 32'hFFFF_FFFF,
                "PARAM0");
      rd_expect(RegParam1, dly_depth | (nlaw << 16), 32'hFFFF_FFFF, "PARAM1");
      rd_expect(RegParam2, filter_roll | (hilbert_count << 8), 32'hFFFF_FFFF, "PARAM2");
      rd_expect(RegCtrl, 0, 32'hFFFF_FFFF, "CTRL");
      rd_expect(RegCmd, 0, 32'hFFFF_FFFF, "CMD");
      rd_expect(RegStatus, 0, 32'hFFFF_FFBF, "STATUS");
      rd_expect(RegErr, 0, 32'hFFFF_FFFF, "ERR");
      rd_expect(RegIrqStatus, 0, 32'hFFFF_FFFF, "IRQ_STATUS");
      rd_expect(RegIrqEnable, 0, 32'hFFFF_FFFF, "IRQ_ENABLE");
      for (int w = 0; w < 4; w++) rd_expect(RegOvrCh0 + 4 * w, 0, 32'hFFFF_FFFF, "OVR_CH");
      for (addr = RegCntOverrun; addr <= RegCntSkipped; addr += 4)
        rd_expect(addr, 0, 32'hFFFF_FFFF, "counter");
      rd_expect(RegPrfPeriod, 0, 32'hFFFF_FFFF, "PRF_PERIOD");
      rd_expect(RegWdog, 4096, 32'hFFFF_FFFF, "WDOG");
      rd(RegSweepNext, data);
      rd_expect(RegSweepActive, 0, 32'hFFFF_FFFF, "SWEEP_ACTIVE");
      rd_expect(RegStartDelay, filter_roll, 32'hFFFF_FFFF, "START_DELAY");
      rd_expect(RegRecLen, RecLenMin, 32'hFFFF_FFFF, "REC_LEN");
      rd_expect(RegDecim, 1, 32'hFFFF_FFFF, "DECIM");
      rd_expect(RegMode, 0, 32'hFFFF_FFFF, "MODE");
      rd_expect(RegDcShift, 0, 32'hFFFF_FFFF, "DC_SHIFT");
      rd_expect(RegNormShift, norm_default, 32'hFFFF_FFFF, "NORM_SHIFT");
      rd_expect(RegPulseWidth, 8, 32'hFFFF_FFFF, "PULSE_WIDTH");
      rd_expect(RegFitSpan, 2, 32'hFFFF_FFFF, "FIT_SPAN");
      for (int j = 0; j < 32; j++) begin
        rd_expect(RegFirA + 4 * j, (j == 31) ? 16384 : 0, 32'hFFFF_FFFF, "FIR_A");
        rd_expect(RegFirB + 4 * j, (j == 31) ? 16384 : 0, 32'hFFFF_FFFF, "FIR_B");
      end
      for (int k = 0; k < hilbert_count; k++) begin
        rd_expect(RegHilbert + 4 * k, spec_hilbert_default(hilbert_count, k), 32'hFFFF_FFFF,
                  "HILBERT");
      end
      rd_expect(RegTcg, 32'h0100_0000, 32'hFFFF_FFFF, "TCG_POS[0]");
      for (int j = 0; j < 16; j++) begin
        if (j > 0) rd_expect(RegTcg + 8 * j, 32'h0000_FFFF, 32'h0000_FFFF, "TCG_POS position");
        rd_expect(RegTcg + 8 * j + 4, 0, 32'hFFFF_FFFF, "TCG_SLOPE");
      end
      for (int ch = 0; ch < nch; ch++)
        rd_expect(RegGainTrim + 4 * ch, 32'h4000, 32'hFFFF_FFFF, "GAIN_TRIM");

      // READ-ONLY AND WRITE-ONLY
      axi_jitter = 40;
      wr(RegId, 32'h1234_5678, 4'hF, 0);
      rd_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID after a write");
      wr(RegParam0, 32'hFFFF_FFFF, 4'hF, 0);
      rd(RegParam0, data);
      wr(RegParam2, 32'hFFFF_FFFF, 4'hF, 0);
      rd_expect(RegParam2, filter_roll | (hilbert_count << 8), 32'hFFFF_FFFF,
                "PARAM2 after a write");
      wr(RegSweepActive, 32'h0001_0007, 4'hF, 0);
      rd_expect(RegSweepActive, 0, 32'hFFFF_FFFF, "SWEEP_ACTIVE after a write");
      rd_expect(RegCmd, 0, 32'hFFFF_FFFF, "CMD");

      // READ AND WRITE WITH RANDOM STROBES
      for (int i = 0; i < 40; i++) begin
        int unsigned rw_regs[13];
        bit [3:0] strb;
        rw_regs = '{
            RegCtrl,
            RegPrfPeriod,
            RegWdog,
            RegSweepNext,
            RegStartDelay,
            RegRecLen,
            RegDecim,
            RegMode,
            RegDcShift,
            RegNormShift,
            RegPulseWidth,
            RegFitSpan,
            RegIrqEnable
        };
        addr = rw_regs[$urandom_range(0, 12)];
        value = $urandom();
        if (addr == RegCtrl) value &= ~CtrlTrigExt;
        strb = $urandom_range(1, 15);
        wr(addr, value, strb, 0);
        rd(addr, data, 0);
      end
      for (int i = 0; i < 24; i++) begin
        case ($urandom_range(
            0, 4
        ))
          0: addr = RegFirA + 4 * $urandom_range(0, 31);
          1: addr = RegFirB + 4 * $urandom_range(0, 31);
          2: addr = RegHilbert + 4 * $urandom_range(0, hilbert_count - 1);
          3: addr = RegTcg + 4 * $urandom_range(0, 31);
          default: addr = RegGainTrim + 4 * $urandom_range(0, nch - 1);
        endcase
        wr(addr, $urandom(), $urandom_range(1, 15), 0);
        rd(addr, data, 0);
      end
      wr(RegIrqEnable, 0, 4'hF, 0);

      // CLAMPS
      wr(RegStartDelay, 3, 4'hF, 0);
      rd_expect(RegStartDelay, filter_roll, 32'hFFFF, "START_DELAY below R");
      wr(RegStartDelay, filter_roll - 1, 4'hF, 0);
      rd_expect(RegStartDelay, filter_roll, 32'hFFFF, "START_DELAY of R - 1");
      wr(RegStartDelay, filter_roll, 4'hF, 0);
      rd_expect(RegStartDelay, filter_roll, 32'hFFFF, "START_DELAY of R");
      wr(RegFitSpan, 32'hFFFF_FFFF, 4'hF, 0);
      rd_expect(RegFitSpan, 3, 32'h3, "FIT_SPAN of 3");
      wr(RegFitSpan, 0, 4'h1, 0);
      rd_expect(RegFitSpan, 0, 32'h3, "FIT_SPAN of 0");
      wr(RegStartDelay, 1000, 4'hF, 0);
      rd_expect(RegStartDelay, 1000, 32'hFFFF, "START_DELAY");
      wr(RegRecLen, 5, 4'hF, 0);
      rd_expect(RegRecLen, RecLenMin, 32'h7FFF, "REC_LEN below 64");
      wr(RegRecLen, 20000, 4'hF, 0);
      rd_expect(RegRecLen, RecLenMax, 32'h7FFF, "REC_LEN above 16384");
      wr(RegDecim, 0, 4'hF, 0);
      rd_expect(RegDecim, 1, 32'h1F, "DECIM 0");
      wr(RegDecim, 31, 4'hF, 0);
      rd_expect(RegDecim, 16, 32'h1F, "DECIM 31");
      wr(RegPulseWidth, 0, 4'hF, 0);
      rd_expect(RegPulseWidth, 1, 32'hFF, "PULSE_WIDTH 0");
      wr(RegSweepNext, 32'h01FF_0000, 4'hF, 0);
      rd_expect(RegSweepNext, nlaw << 16, 32'h01FF_0000, "SEQ_LEN above nlaw");

      // W1C AND THE ERROR INTERRUPT
      wr(RegErr, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegStartDelay, 10, 4'hF, 0);
      rd_expect(RegErr, 1 << ErrStartClamp, 32'hFFFF_FFFF, "ERR after a clamped START_DELAY");
      rd_expect(RegIrqStatus, 1 << IrqError, 32'hFFFF_FFFF, "IRQ_STATUS after an ERR bit rose");
      wr(RegIrqEnable, 1 << IrqError, 4'hF, 0);
      wait_cycles(2);
      if (vif.irq !== 1'b1) npa_log::error("irq_o low with IRQ.ERROR set and enabled");
      wr(RegErr, 32'h0000_FF00, 4'hE, 0);
      rd_expect(RegErr, 1 << ErrStartClamp, 32'hFFFF_FFFF, "ERR after a W1C of other bytes");
      wr(RegErr, 1 << ErrStartClamp, 4'hF, 0);
      rd_expect(RegErr, 0, 32'hFFFF_FFFF, "ERR after W1C");
      wait_cycles(2);
      if (vif.irq !== 1'b1)
        npa_log::error("irq_o fell when ERR was cleared but IRQ_STATUS was not");
      wr(RegIrqStatus, 1 << IrqError, 4'hF, 0);
      rd_expect(RegIrqStatus, 0, 32'hFFFF_FFFF, "IRQ_STATUS after W1C");
      wait_cycles(2);
      if (vif.irq !== 1'b0) npa_log::error("irq_o high after IRQ_STATUS was cleared");

      // OVERRANGE
      ovr_next[3] = 1'b1;
      ovr_next[nch-1] = 1'b1;
      wait_cycles(3 * cps);
      expected = 0;
      for (int w = 0; w < 4; w++) begin
        expected = 0;
        if (w == 0) expected |= 32'h8;
        if (w == (nch - 1) / 32) expected |= 32'h1 << ((nch - 1) % 32);
        rd_expect(RegOvrCh0 + 4 * w, expected, 32'hFFFF_FFFF, "OVR_CH");
      end
      rd_expect(RegErr, 1 << ErrOverrange, 32'hFFFF_FFFF, "ERR after an overrange bit");
      wr(RegOvrCh0, 32'h8, 4'hF, 0);
      rd_expect(RegOvrCh0, (nch - 1 < 32) ? (32'h1 << (nch - 1)) : 0, 32'hFFFF_FFFF,
                "OVR_CH0 after W1C");
      wr(RegOvrCh0 + 4 * ((nch - 1) / 32), 32'hFFFF_FFFF, 4'hF, 0);
      rd_expect(RegOvrCh0 + 4 * ((nch - 1) / 32), 0, 32'hFFFF_FFFF, "OVR_CH after W1C");
      wr(RegErr, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegIrqEnable, 0, 4'hF, 0);

      // COUNTERS CLEAR ON ANY WRITE
      for (addr = RegCntOverrun; addr <= RegCntSkipped; addr += 4) begin
        wr(addr, $urandom(), 4'hF, 0);
        rd_expect(addr, 0, 32'hFFFF_FFFF, "counter after a write");
      end

      // UNMAPPED ADDRESSES
      unmapped = '{
          32'h028,
          32'h02C,
          32'h05C,
          32'h068,
          32'h07C,
          32'h088,
          32'h0FC,
          32'h120,
          32'h200,
          32'hFFC,
          32'h1180,
          32'h11FC,
          32'h1280,
          32'h13FC,
          32'h2800,
          32'h3FFC,
          32'h10000,
          32'h3F_FFFC
      };
      if (hilbert_count < HilbertWordsMax) unmapped.push_back(RegHilbert + 4 * hilbert_count);
      if (nch < 128) begin
        unmapped.push_back(RegGainTrim + 4 * nch);
        unmapped.push_back(law_addr(bank_laws, 8 * nch));
        unmapped.push_back(law_addr(bank_laws, 32'h2000 + 4 * nch));
      end
      if (nlaw < 256) begin
        unmapped.push_back(seq_addr(0, nlaw));
        unmapped.push_back(seq_addr(1, nlaw));
        unmapped.push_back(law_addr(nlaw, 0));
      end
      unmapped.push_back(law_addr(bank_laws, 32'h2240));
      unmapped.push_back(law_addr(bank_laws, 32'h3FFC));
      foreach (unmapped[i]) begin
        rd(unmapped[i], data, 2);
        wr(unmapped[i], 32'hA5A5_5A5A, 4'hF, 2);
      end
      if (nch < 128)
        rd_expect(RegGainTrim + 4 * (nch - 1), 0, 32'h0, "GAIN_TRIM next to an unmapped word");
      for (int ch = 0; ch < nch; ch++) rd(RegGainTrim + 4 * ch, data, 0);

      // LAW MEMORY AND SEQUENCE TABLES WHILE NOTHING IS IN USE
      for (int i = 0; i < 16; i++) begin
        int law;
        int unsigned mask;
        int word;
        law = $urandom_range(0, nlaw - 1);
        case (i % 4)
          0: begin
            addr = law_addr(
                law,
                8 * (128 * $urandom_range(
                    0, 7
                ) + $urandom_range(
                    0, nch - 1
                )) + 4 * $urandom_range(
                    0, 1)
            );
            mask = 32'hFFFF_FFFF;
          end
          1: begin
            addr = law_addr(law, 32'h2000 + 4 * $urandom_range(0, nch - 1));
            mask = 32'h03FF_1FFF;
          end
          2: begin
            word = $urandom_range(0, 15);
            addr = law_addr(law, 32'h2200 + 4 * word);
            mask = header_mask(word);
          end
          default: begin
            addr = seq_addr($urandom_range(0, 1), $urandom_range(0, nlaw - 1));
            mask = 32'h0000_FFFF;
          end
        endcase
        value = $urandom();
        wr(addr, value, 4'hF, 0);
        rd_expect(addr, value, mask, "law memory or sequence table");
        rd(addr, data, 0);
        wr(addr, ~value, 4'h3, 2);
        rd_expect(addr, data, 32'hFFFF_FFFF, "after a refused partial write");
        wr(addr, ~value, 4'h8, 2);
        rd_expect(addr, data, 32'hFFFF_FFFF, "after a refused partial write");
      end
      wr(law_addr(bank_laws, 32'h221C), 32'hDEAD_BEEF, 4'hF, 0);
      rd_expect(law_addr(bank_laws, 32'h221C), 32'hDEAD_BEEF, 32'hFFFF_FFFF, "header word 0x221C");

      // BANKS AND TABLES IN USE
      wr(seq_addr(0, 0), 32'h0000_0100, 4'hF, 0);
      wr(law_addr(0, 0), 32'h0000_0040, 4'hF, 0);
      wr(law_addr(bank_laws, 0), 32'h0000_0080, 4'hF, 0);
      set_sweep(0, 1'b1, 1'b0, 4);
      rd_expect(RegSweepActive, 32'h0004_0002, 32'hFFFF_FFFF, "SWEEP_ACTIVE after a swap");
      wr(law_addr(0, 0), 32'h0000_1234, 4'hF, 2);
      rd(law_addr(0, 0), data, 2);
      wr(law_addr(bank_laws - 1, 32'h2200), 32'h0000_1234, 4'hF, 2);
      wr(seq_addr(0, 0), 32'h0000_0203, 4'hF, 2);
      rd(seq_addr(0, 0), data, 2);
      wr(law_addr(bank_laws, 0), 32'h0000_00C0, 4'hF, 0);
      rd_expect(law_addr(bank_laws, 0), 32'h0000_00C0, 32'hFFFF_FFFF, "law in the idle bank");
      wr(seq_addr(1, 3), 32'h0000_0405, 4'hF, 0);
      rd_expect(seq_addr(1, 3), 32'h0000_0405, 32'hFFFF_FFFF, "idle sequence table");

      // ARM AND DISARM
      wr(RegPrfPeriod, 0, 4'hF, 0);
      wr(RegCtrl, 0, 4'hF, 0);
      wr(RegCmd, CmdArm | CmdDisarm, 4'hF, 0);
      rd_expect(RegStatus, 0, StatusArmed, "STATUS.ARMED after ARM with DISARM");
      wr(RegCmd, CmdArm, 4'hF, 0);
      rd_expect(RegStatus, StatusArmed, StatusArmed, "STATUS.ARMED after ARM");
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      poll(RegStatus, StatusArmed, 0, 1000, "disarm");

      // A table with SEQ_LEN zero is not in use, and ARM is refused.
      set_sweep(1, 1'b0, 1'b1, 0);
      wr(law_addr(bank_laws, 0), 32'h0000_0100, 4'hF, 2);
      wr(law_addr(0, 0), 32'h0000_0140, 4'hF, 0);
      wr(seq_addr(0, 1), 32'h0000_0506, 4'hF, 0);
      wr(seq_addr(1, 1), 32'h0000_0708, 4'hF, 0);
      wr(RegErr, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      rd_expect(RegErr, 1 << ErrArmRefused, 1 << ErrArmRefused, "ERR.ARM_REFUSED");
      rd_expect(RegStatus, 0, StatusArmed, "STATUS.ARMED after a refused arm");
      set_sweep(0, 1'b0, 1'b0, 0);

      // A WRITE AND A READ WAITING TOGETHER
      axi_jitter = 0;
      for (int i = 0; i < 8; i++) begin
        int unsigned order_regs[6];
        order_regs = '{
            RegPrfPeriod,
            RegWdog,
            RegStartDelay,
            RegGainTrim,
            RegFirA + 8,
            law_addr(bank_laws + 3, 32'h2210)
        };
        addr = order_regs[i%6];
        value = (i % 6 == 2) ? 100 + i : $urandom();
        fork
          axi_write_raw(addr, value, 4'hF, resp_write, 1'b1);
          axi_read_raw(addr, read_data, resp_read);
        join
        model_resp = npa_model_axi_read_at(model, last_read_start, int'(addr), model_data);
        if (resp_read != model_resp)
          npa_log::error($sformatf("read %06h: RRESP %0d, model %0d", addr, resp_read, model_resp));
        if (read_data != model_data) begin
          npa_log::error($sformatf(
                         "read %06h presented with a write of %08h in the same cycle: %08h, the model gives %08h",
                         addr,
                         value,
                         read_data,
                         model_data
                         ));
        end
        if (is_memory(addr)) written[addr>>2] = 1'b1;
      end

      check_end(0, 0);
    endtask

    // A multi-shot sweep of bank A, a swap to bank B requested in mid-sweep, and
    // a second sweep of bank B, under random backpressure.
    task t_sweep_int();
      int start;
      int len;
      int entries_a;
      int entries_b;
      int prf;
      int max_delay;
      int amp;
      int unsigned data;
      budget = 1500000;
      start_block();
      clear_counters();
      start = 160;
      len = 128;
      entries_a = 6;
      entries_b = 4;
      max_delay = 150;
      amp = adc_max / 6;
      prf = t_prf_min(start, len) + 40;

      // CHANNELS
      for (int ch = 0; ch < nch; ch++) adc_dc[ch] = $urandom_range(0, adc_max / 16) - adc_max / 32;
      adc_noise = adc_max / 64;
      for (int ch = 0; ch < nch; ch++)
        wr(RegGainTrim + 4 * ch, $urandom_range(32'h3000, 32'h5FFF), 4'hF, 0);
      write_settings(start, len, 1, 0, 4, norm_default, 6);
      commit_settings();

      // LAWS AND TABLES OF BOTH BANKS
      setup_bank_sweep(0, 0, entries_a, start, len, norm_default, max_delay, amp);
      laws[1].echo_amp = 4 * adc_max;  // full scale, clipped on every channel
      setup_bank_sweep(1, 1, entries_b, start, len, norm_default, max_delay, amp);
      set_sweep(0, 1'b1, 1'b0, entries_a);

      // SWEEP OF BANK A, SWAP IN MID-SWEEP
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 70;
      gate_duty = 50;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(2, 4 * prf);
      wr(law_addr(1, 0), 32'h40, 4'hF, 2);
      wr(seq_addr(0, 1), 32'h0, 4'hF, 2);
      wr(law_addr(bank_laws + 1, 32'h2218), laws[bank_laws+1].header_word(6), 4'hF, 0);
      rec_stall_until = cycle + 600;
      set_sweep(1, 1'b0, 1'b1, entries_b, 1'b0);
      poll(RegStatus, StatusSwapPending, 0, (entries_a + 2) * prf, "swap at the sweep boundary");
      npa_model_sync(model);
      active_table = 1;
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, (entries_b + 2) * prf, "second sweep");
      rd_expect(RegSweepActive, 32'h4 | (entries_b << 16) | 1, 32'hFFFF_FFFF, "SWEEP_ACTIVE");
      check_end(0, entries_a + entries_b);
    endtask

    // Envelope and RF output with decimation 1, 7 and 16, and a TCG ramp.
    task t_decim_env();
      int start;
      int len;
      int entries;
      int prf;
      int modes[5];
      int decims[5];
      int norms[5];
      budget = 1000000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len = 100;
      entries = 3;
      modes = '{1, 1, 1, 0, 0};
      decims = '{1, 7, 16, 7, 16};
      norms = '{
          norm_default,
          norm_default,
          norm_default > 3 ? norm_default - 3 : 0,
          norm_default,
          norm_default
      };
      prf = t_prf_min(start, len) + 16;
      adc_noise = adc_max / 40;
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      for (int run = 0; run < 5; run++) begin
        write_settings(start, len, decims[run], modes[run], 0, norms[run], 8);
        if (run == 1) begin
          wr(RegTcg, 32'h0100_0000, 4'hF, 0);
          wr(RegTcg + 4, 32'd40000, 4'hF, 0);
          wr(RegTcg + 8, 32'h0200_0040, 4'hF, 0);
          wr(RegTcg + 12, -32'sd20000, 4'hF, 0);
        end
        if (run == 3) begin
          wr(RegTcg + 8, 32'h0000_FFFF, 4'hF, 0);
          wr(RegTcg + 4, 32'd0, 4'hF, 0);
        end
        commit_settings();
        rec_duty  = 60 + 10 * run;
        gate_duty = 80;
        run_single_sweep(prf, (entries + 2) * prf);
        drain();
        npa_log::info($sformatf(
                      "decimation %0d, %s: %0d records so far",
                      decims[run],
                      modes[run] ? "envelope" : "RF",
                      rec_sb.records
                      ));
      end
      check_end(0, 5 * entries);
    endtask

    // Reset in mid-traffic, an AXI write and a strobe in the first cycle after
    // it, then a clean sweep from laws kept through the reset.
    task t_reset_traffic();
      int start;
      int len;
      int entries;
      int prf;
      int unsigned data;
      longint first_cycle;
      int resp;
      budget = 800000;
      start_block();
      clear_counters();
      start = filter_roll + 33;
      len = 96;
      entries = 4;
      prf = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 60, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 2, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 50;
      gate_duty = 50;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(2, 4 * prf);
      wait_cycles(prf / 3);

      // RESET WITH RECORDS, GATE RESULTS AND STROBES IN FLIGHT
      npa_log::info($sformatf("reset in cycle %0d, %0d record beats seen", cycle, rec_sb.data_beats
                    ));
      reset_in_traffic(6);

      // A strobe during the release is ignored, the one in the first cycle counts.
      adc_manual = 1'b1;
      vif.adc_strobe <= 1'b0;
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      vif.adc_strobe <= 1'b1;
      vif.adc_ovr <= '0;
      vif.adc_ovr[1] <= 1'b1;
      @(posedge vif.clk);
      first_cycle = edge_cycle() + 1;
      npa_log::info($sformatf(
                    "internal reset ends at %0t, strobes in cycles %0d (ignored) and %0d",
                    $time,
                    first_cycle - 1,
                    first_cycle
                    ));
      vif.adc_strobe <= 1'b1;
      vif.adc_ovr <= '0;
      vif.adc_ovr[2] <= 1'b1;
      axi_jitter = 0;
      fork
        wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
        begin
          @(posedge vif.clk);
          vif.adc_strobe <= 1'b0;
          vif.adc_ovr <= '0;
        end
      join
      if (last_aw_cycle != first_cycle || last_w_cycle != first_cycle) begin
        npa_log::error($sformatf(
                       "write in the first cycle after reset (%0d) was taken in cycles %0d and %0d",
                       first_cycle,
                       last_aw_cycle,
                       last_w_cycle
                       ));
      end
      adc_wait = cps;
      adc_manual = 1'b0;
      adc_run = 1'b1;
      axi_jitter = 30;
      rd_expect(RegCtrl, CtrlTrigOutEn, 32'hFFFF_FFFF, "CTRL written in the first cycle");
      rd_expect(RegOvrCh0, 32'h4, 32'hFFFF_FFFF, "OVR_CH0 after strobes around the reset release");
      rd_expect(RegErr, 1 << ErrOverrange, 32'hFFFF_FFFF, "ERR after the first strobe");
      rd_expect(RegSweepActive, 0, 32'hFFFF_FFFF, "SWEEP_ACTIVE after reset");
      rd_expect(RegStatus, 0, StatusArmed | StatusState, "STATUS after reset");
      rd_expect(RegCntShots, 0, 32'hFFFF_FFFF, "CNT_SHOTS after reset");

      // CLEAN SWEEP FROM THE KEPT LAWS
      clear_counters();
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 1, 3, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 60;
      run_single_sweep(prf, (entries + 2) * prf);
      check_end(0, entries);
    endtask

    // A short sweep meant to run from a random start state of the block.
    task t_random_init();
      int start;
      int len;
      int entries;
      int prf;
      budget = 600000;
      start_block();
      clear_counters();
      start = filter_roll + 23;
      len = 80;
      entries = 3;
      prf = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 50, adc_max / 4);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 3, 0, 2, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 70;
      gate_duty = 70;
      run_single_sweep(prf, (entries + 2) * prf);
      check_end(0, entries);
    endtask

    // Triggers at T_PRF_MIN give no overrun at any strobe phase, one cycle
    // faster loses a trigger at the worst phase, and much faster loses many.
    task t_overrun();
      int start;
      int len;
      int entries;
      int prf_min;
      int prf;
      int lost;
      int lost_fast;
      int total_overrun;
      int gap;
      int runs;
      budget = 3000000;
      start_block();
      clear_counters();
      start = filter_roll;
      len = int'(RecLenMin);
      entries = cps + 2;
      prf_min = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 20, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      total_overrun = 0;
      lost_fast = 0;
      runs = 2 * cps + 1;

      for (int run = 0; run < runs; run++) begin
        int first_fire;
        if (run < cps) prf = prf_min;
        else if (run < 2 * cps) prf = prf_min - 1;
        else prf = (prf_min * 3) / 5;
        wr(RegPrfPeriod, prf, 4'hF, 0);

        // The arm write starts a fixed number of cycles after a strobe, so each
        // run of a group has its own trigger phase against the strobes.
        axi_jitter = 0;
        @(posedge vif.clk);
        while (vif.adc_strobe !== 1'b1) @(posedge vif.clk);
        repeat (run % cps) @(posedge vif.clk);
        first_fire = fires_seen;
        wr(RegCmd, CmdArm, 4'hF, 0);
        axi_jitter = 30;
        wait_fires(first_fire + 1, 3 * prf + 400);
        poll(RegStatus, StatusArmed | StatusState, 0, (3 * entries + 4) * prf, "sweep");

        // Triggers come every prf cycles, so the gap between two shots tells
        // how many triggers in between were lost.
        lost = 0;
        for (int i = first_fire + 1; i < fires_seen; i++) begin
          gap = int'(fire_cycles[i] - fire_cycles[i-1]);
          lost += (gap + prf / 2) / prf - 1;
          if (gap < prf_min - cps + 1) begin
            npa_log::error($sformatf(
                           "shots fired %0d cycles apart, less than T_PRF_MIN - CPS + 1 = %0d",
                           gap,
                           prf_min - cps + 1
                           ));
          end
          if (run < cps && (prf_min % cps) == 0 && gap != prf) begin
            npa_log::error($sformatf("trigger period %0d: shots fired %0d cycles apart", prf, gap));
          end
          if (fire_entries[i] != (fire_entries[i-1] + 1) % entries) begin
            npa_log::error($sformatf(
                           "shot after entry %0d used entry %0d", fire_entries[i-1], fire_entries[i]
                           ));
          end
        end
        if (fires_seen - first_fire != entries) begin
          npa_log::error(
              $sformatf("period %0d: %0d shots, expected %0d", prf, fires_seen - first_fire, entries
              ));
        end
        if (run < cps && lost != 0) begin
          npa_log::error($sformatf(
                         "period T_PRF_MIN = %0d, phase %0d: %0d triggers lost", prf, run, lost));
        end
        if (run >= cps && run < 2 * cps) lost_fast += lost;
        if (run == 2 * cps && lost < entries - 1) begin
          npa_log::error($sformatf("period %0d: only %0d triggers lost", prf, lost));
        end
        total_overrun += lost;
        rd_expect(RegCntOverrun, total_overrun, 32'hFFFF_FFFF, "CNT_OVERRUN");
        npa_log::info($sformatf(
                      "trigger period %0d (T_PRF_MIN %0d), phase %0d: %0d overruns",
                      prf,
                      prf_min,
                      run % cps,
                      lost
                      ));
      end
      if (lost_fast == 0) npa_log::error("period T_PRF_MIN - 1 lost no trigger at any phase");
      check_end(total_overrun, runs * entries);
    endtask

    // Record stream stalls: 2,048 cycles at the shortest period lose nothing,
    // a long stall over long records truncates and loses records, and a gate
    // stream stall drops gate results but still ends the sweep.
    task t_stall();
      int start;
      int len;
      int entries_short;
      int entries_long;
      int long_len;
      int entries_gate;
      int entries;
      int prf;
      int unsigned data;
      int trunc_before;
      budget = 3000000;
      start_block();
      clear_counters();
      start = filter_roll;
      len = int'(RecLenMin);

      // Enough long shots to overfill the output FIFO by two, and enough
      // short ones to overfill the gate FIFO by four results.
      // One shot of long records must end mid-record in a full FIFO. At eight beams,
      // 1,024 samples fill it exactly, so every closing beat waits and nothing truncates.
      entries_short = 12;
      long_len = (nbeam * (1024 / 4) >= int'(OutFifoDepth)) ? 2048 : 1024;
      entries_long = int'(OutFifoDepth) / (nbeam * (long_len / 4 + 1)) + 3;
      entries_gate = int'(GateFifoDepth) / (int'(GateBeats) * nbeam) + 4;
      if (entries_gate > nlaw) entries_gate = nlaw;
      entries = entries_short;
      if (entries_long > entries) entries = entries_long;
      if (entries_gate > entries) entries = entries_gate;
      prf = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 20, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries_short);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);

      // 2,048-CYCLE STALLS AT THE SHORTEST PERIOD
      gate_duty = 60;
      rec_duty  = 90;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(2, 4 * prf);
      rec_stall_until = cycle + 2048;
      wait_fires(7, 8 * prf);
      rec_stall_until = cycle + 2048;
      poll(RegStatus, StatusArmed | StatusState, 0, (entries_short + 2) * prf,
           "sweep with short stalls");
      drain();
      if (rec_sb.truncated != 0 || rec_sb.lost_reported != 0) begin
        npa_log::error($sformatf(
                       "2,048-cycle stalls: %0d records truncated and %0d lost, expected none",
                       rec_sb.truncated,
                       rec_sb.lost_reported
                       ));
      end
      rd_expect(RegCntTrunc, 0, 32'hFFFF_FFFF, "CNT_TRUNC after 2,048-cycle stalls");
      rd_expect(RegCntLost, 0, 32'hFFFF_FFFF, "CNT_LOST after 2,048-cycle stalls");

      // LONG STALL OVER LONG RECORDS
      len = long_len;
      prf = t_prf_min(start, len);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      set_sweep(0, 1'b1, 1'b0, entries_long);
      rec_stall_until = cycle + (entries_long + 2) * prf;
      run_single_sweep(prf, (entries_long + 2) * prf);
      wait_cycles(int'(rec_stall_until - cycle) > 0 ? int'(rec_stall_until - cycle) : 0);
      drain();
      if (rec_sb.truncated == 0) begin
        npa_log::error($sformatf(
                       "a long stall over %0d long shots truncated no record", entries_long));
      end
      trunc_before = rec_sb.trunc_flags;
      rd_expect(RegCntTrunc, trunc_before, 32'hFFFF_FFFF, "CNT_TRUNC after a long stall");
      wr(RegCntTrunc, 0, 4'hF, 0);
      rd_expect(RegCntTrunc, 0, 32'hFFFF_FFFF, "CNT_TRUNC after a clearing write");
      rec_sb.trunc_flags = 0;

      // GATE STREAM STALL ACROSS THE SWEEP END
      len = int'(RecLenMin);
      prf = t_prf_min(start, len);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      set_sweep(0, 1'b1, 1'b0, entries_gate);
      wr(RegIrqStatus, 1 << IrqSweepEnd, 4'hF, 0);
      gate_stall_until = cycle + (entries_gate + 2) * prf;
      rec_duty = 100;
      run_single_sweep(prf, (entries_gate + 2) * prf);
      poll(RegIrqStatus, 1 << IrqSweepEnd, 1 << IrqSweepEnd, 2000,
           "sweep end with a stalled gate stream");
      wait_cycles(int'(gate_stall_until - cycle) > 0 ? int'(gate_stall_until - cycle) : 0);
      drain();
      if (rec_sb.lost_reported == 0)
        npa_log::error("no LOST count reached a closing beat after the long stall");
      check_end(0, entries_short + entries_long + entries_gate);
      rd(RegCntGateDrop, data, 0, 1'b0);
      if (data == 0 && entries_gate * nbeam * int'(GateBeats) > int'(GateFifoDepth)) begin
        npa_log::error($sformatf(
                       "a gate stream stall over %0d shots dropped no gate result", entries_gate));
      end
    endtask

    // CMD.ABORT in mid-record, then the strobe watchdog in mid-record, then a
    // clean sweep.
    task t_abort();
      int start;
      int len;
      int entries;
      int prf;
      int unsigned data;
      budget = 1000000;
      start_block();
      clear_counters();
      start = 100;
      len = 256;
      entries = 4;
      prf = t_prf_min(start, len) + 100;
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 60, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 80;

      // ABORT COMMAND
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(2, 3 * prf);
      wait_cycles((start + len / 2) * cps);
      wr(RegCmd, CmdAbort, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 4000, "abort");
      poll(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd, 2000, "IRQ.ABORT_END after CMD.ABORT");
      drain();
      if (rec_sb.aborted != nbeam) begin
        npa_log::error(
            $sformatf(
            "CMD.ABORT in mid-record: %0d aborted records, expected %0d", rec_sb.aborted, nbeam));
      end
      wr(RegIrqStatus, 1 << IrqAbortEnd, 4'hF, 0);

      // STROBE WATCHDOG
      // The arm waits for the window of the aborted shot.
      wr(RegWdog, 300, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(3, 3 * prf + int'(TxWindow));
      wait_cycles((start + len / 2) * cps);
      adc_run = 1'b0;
      wait_cycles(300 + 8 * cps);
      npa_model_abort(model);
      poll(RegStatus, StatusArmed | StatusState, 0, 4000, "watchdog");
      rd_expect(RegErr, 1 << ErrWdog, 1 << ErrWdog, "ERR.WDOG");
      poll(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd, 2000,
           "IRQ.ABORT_END after the watchdog");
      adc_run = 1'b1;
      drain();
      if (rec_sb.aborted != 2 * nbeam) begin
        npa_log::error($sformatf(
                       "watchdog in mid-record: %0d aborted records in all, expected %0d",
                       rec_sb.aborted,
                       2 * nbeam
                       ));
      end

      // CLEAN SWEEP
      wr(RegWdog, 4096, 4'hF, 0);
      run_single_sweep(prf, (entries + 2) * prf);
      err_allowed = 1 << ErrWdog;
      check_end(0, 3 + entries);
    endtask

    // Entries with laws in two banks, or in a bank the sweep does not allow,
    // are skipped; a skipped last entry still ends the sweep.
    task t_skip();
      int start;
      int len;
      int prf;
      int unsigned err;
      int a_tx;
      int b_tx;
      budget = 800000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len   = 64;
      prf   = t_prf_min(start, len) + 20;
      make_laws(0, 0, nbeam, 10, 40, 8, adc_max / 5, len, norm_default);
      make_laws(1, 0, nbeam, 10, 40, 8, adc_max / 5, len, norm_default);
      a_tx = 10;
      b_tx = bank_laws + 10;

      // TABLE 0, BOTH BANKS
      program_entry(0, 0, a_tx, 0);
      program_entry(0, 1, a_tx, bank_laws);
      program_entry(0, 2, b_tx, bank_laws);
      program_entry(0, 3, b_tx, 0);

      // TABLE 1, BANK A ONLY
      program_entry(1, 0, a_tx, 0);
      program_entry(1, 1, b_tx, bank_laws);
      program_entry(1, 2, a_tx, 0);

      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty = 90;
      gate_duty = 90;

      // The model learns of a skipped entry only at the next shot, so the
      // skip counters, flags and sweep ends are checked here instead.
      err_model_mask = ErrModelBits & ~((1 << ErrSkipBank) | (1 << ErrSkipSplit));
      irq_model_mask = irq_model_mask & ~((1 << IrqSweepEnd) | (1 << IrqError));

      set_sweep(0, 1'b1, 1'b1, 4);
      run_single_sweep(prf, 8 * prf);
      poll(RegIrqStatus, 1 << IrqSweepEnd, 1 << IrqSweepEnd, 4000,
           "sweep end after a skipped last entry");
      rd_expect(RegCntSkipped, 2, 32'hFFFF_FFFF, "CNT_SKIPPED after table 0");
      rd_expect(RegErr, 1 << ErrSkipSplit, (1 << ErrSkipSplit) | (1 << ErrSkipBank),
                "ERR after table 0");
      drain();
      wr(RegIrqStatus, 1 << IrqSweepEnd, 4'hF, 0);

      set_sweep(1, 1'b1, 1'b0, 3);
      run_single_sweep(prf, 8 * prf);
      poll(RegIrqStatus, 1 << IrqSweepEnd, 1 << IrqSweepEnd, 4000, "sweep end of table 1");
      rd_expect(RegErr, (1 << ErrSkipSplit) | (1 << ErrSkipBank),
                (1 << ErrSkipSplit) | (1 << ErrSkipBank), "ERR after table 1");
      if (fire_entries.size() != 4 || fire_entries[0] != 0 || fire_entries[1] != 2 ||
          fire_entries[2] != 0 || fire_entries[3] != 2) begin
        npa_log::error($sformatf("entries fired %p, expected 0, 2, 0, 2", fire_entries));
      end
      check_end(0, 4, 3, 2);
    endtask

    // External trigger edges: one while disarmed is ignored, one during a shot
    // is an overrun, and a transmit law whose pulses reach past the shot
    // window is cut.
    task t_trig_ext();
      int start;
      int len;
      int entries;
      int spacing;
      int first_fire;
      longint latency;
      budget = 800000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len = 64;
      entries = 3;
      spacing = int'(TxWindow) + 600;
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);

      // Entry 1 fires the wrapped transmit law, whose late channels are cut.
      for (int ch = 0; ch < nch; ch += 3)
        laws[bank_laws-7].tx_delay[ch] = int'(TxWindow) - 1 - ch % 8;
      for (int ch = 0; ch < nch; ch += 3) laws[bank_laws-7].tx_en[ch] = 1'b1;
      program_law(bank_laws - 7);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 12);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn | CtrlSingle, 4'hF, 0);

      // DISARMED
      ext_trigger();
      wait_cycles(400);
      if (fires_seen != 0) npa_log::error("a trigger edge while disarmed fired a shot");

      // ARMED
      wr(RegCmd, CmdArm, 4'hF, 0);
      for (int e = 0; e < entries; e++) begin
        first_fire = fires_seen;
        ext_trigger();
        wait_fires(first_fire + 1, 200);
        if (fires_seen > first_fire) begin
          latency = fire_cycles[first_fire] - trig_rise_cycle;
          if (latency < 3 + int'(TSetup) + 1 || latency > 4 + int'(TSetup) + cps) begin
            npa_log::error($sformatf(
                           "trigger pin rose in cycle %0d, shot fired %0d cycles later",
                           trig_rise_cycle,
                           latency
                           ));
          end
        end
        if (e == 0) begin
          wait_cycles(200);
          ext_trigger();
        end
        wait_cycles(spacing);
      end
      rd_expect(RegStatus, 0, StatusArmed | StatusState, "STATUS after a single sweep");
      rd_expect(RegErr, 1 << ErrTxCut, 1 << ErrTxCut, "ERR.TX_CUT");
      check_end(1, entries);
    endtask

    // Strobes closer than CLK_PER_SAMPLE while idle set ERR.STROBE, and the
    // sweep after them is correct.
    task t_strobe_err();
      int start;
      int len;
      int entries;
      int prf;
      budget = 600000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len = 64;
      entries = 3;
      prf = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, 1 << IrqError, 4'hF, 0);

      // STROBES ONE CYCLE APART
      adc_run = 1'b0;
      wait_cycles(2 * cps);
      adc_manual = 1'b1;
      vif.adc_strobe <= 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      vif.adc_strobe <= 1'b0;
      @(posedge vif.clk);
      adc_wait = cps;
      adc_manual = 1'b0;
      adc_run = 1'b1;
      rd_expect(RegErr, 1 << ErrStrobe, 32'hFFFF_FFFF, "ERR after strobes one cycle apart");
      rd_expect(RegIrqStatus, 1 << IrqError, 1 << IrqError, "IRQ.ERROR after ERR.STROBE");
      wait_cycles(2);
      if (vif.irq !== 1'b1) npa_log::error("irq_o low with IRQ.ERROR set and enabled");
      wr(RegErr, 1 << ErrStrobe, 4'hF, 0);
      wr(RegIrqStatus, 1 << IrqError, 4'hF, 0);
      rd_expect(RegErr, 0, 32'hFFFF_FFFF, "ERR after W1C");

      // SWEEP
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 80;
      run_single_sweep(prf, (entries + 2) * prf);
      check_end(0, entries);
    endtask

  endclass

endpackage
