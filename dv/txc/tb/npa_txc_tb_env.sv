// Drivers, monitor and checker of the coded transmit beamformer testbench.
`timescale 1ns / 1ps
package npa_txc_tb_env_pkg;
  import npa_txc_model_dpi_pkg::*;
  import npa_txc_regs_pkg::*;

  localparam int MaxNch = 128;

  class npa_txc_env;
    virtual npa_txc_tb_if vif;
    chandle model;
    string test_name;
    int seed;
    int nch;
    int dac_w;
    int wave_depth;
    int nwave;
    int nlaw;
    int cps;

    // Time base
    longint cycle;
    int accepted_edges;
    longint checked_cycles;

    // Strobe driver
    bit strobe_run;
    int strobe_phase;
    longint early_strobe_at;  // one strobe a cycle after a regular one, from here
    longint strobe_pause_from;
    longint strobe_pause_until;
    longint last_strobe_cycle;

    // Output monitor
    longint words_lit;
    longint enables_seen;
    longint trig_seen;
    longint trig_log[$];
    longint irq_cycles;
    longint output_mismatches;
    longint last_active_cycle;  // last cycle with an enable or word on
    longint cmd_served_at;      // last CMD write served
    longint cmd_served_model;   // the same, in model cycles
    longint trig_at_model;      // a trigger in exactly this model cycle
    longint strobe_at_model[$]; // strobes in exactly these model cycles
    int trig_pulse_left;
    int phase_at_action;        // model phase in the cycle that CMD acted on
    int unsigned scratch;

    // Register port monitor
    int unsigned aw_addr;
    int unsigned w_data;
    bit [3:0] w_strb;
    bit aw_done;
    bit w_done;
    bit bvalid_q;
    int write_resp_model;
    int unsigned ar_addr;
    bit ar_done;
    bit rvalid_q;
    longint write_serve_at;
    longint read_serve_at;
    bit read_after_write;
    int unsigned read_data_model;
    int read_resp_model;
    longint writes_checked;
    longint reads_checked;

    // Register port driver
    int axi_delay_percent;  // chance of a wait cycle before each valid and ready
    int axi_skew;           // cycles from AWVALID to WVALID, negative for data first

    // Cover points, counted from the model's view of each cycle
    longint cover_count[string];
    bit held_q;
    longint overruns_q;
    longint accepted_q;
    longint sweeps_q;
    int unsigned cmd_data;

    int errors;
    longint cycle_limit;

    function new(virtual npa_txc_tb_if vif, string test_name, int seed, int nch, int dac_w,
                 int wave_depth, int nwave, int nlaw, int cps);
      this.vif = vif;
      this.test_name = test_name;
      this.seed = seed;
      this.nch = nch;
      this.dac_w = dac_w;
      this.wave_depth = wave_depth;
      this.nwave = nwave;
      this.nlaw = nlaw;
      this.cps = cps;
      model = npa_txc_model_new(nch, dac_w, wave_depth, nwave, nlaw, cps);
      if (model == null) $fatal(1, "the model refused the build parameters");
      cycle_limit = 3_000_000;
      cmd_served_at = -10;
      trig_at_model = -1;
      phase_at_action = -1;
      early_strobe_at = -1;
      strobe_pause_from = -1;
      strobe_pause_until = -1;
      strobe_run = 1'b1;
      clear_state();
    endfunction

    // State that a reset of the block clears
    function void clear_state();
      last_strobe_cycle = -100;
      aw_done = 1'b0;
      w_done = 1'b0;
      ar_done = 1'b0;
      bvalid_q = 1'b0;
      rvalid_q = 1'b0;
      write_serve_at = -1;
      read_serve_at = -1;
      read_after_write = 1'b0;
    endfunction

    function void fail(string text);
      errors++;
      $error("%s: cycle %0d: %s", test_name, cycle, text);
      if (errors >= 20) $fatal(1, "%s: too many failures", test_name);
    endfunction

    function longint model_cycle();
      return npa_txc_model_cycle(model);
    endfunction

    // PROCESSES
    task start();
      fork
        monitor_loop();
        strobe_loop();
      join_none
    endtask

    task monitor_loop();
      forever begin
        @(posedge vif.clk);
        monitor_cycle();
      end
    endtask

    // MONITOR
    // Runs at every rising edge on the values of the cycle just ended: the
    // outputs are compared with the model's cycle, then the register accesses
    // served in it and its strobe and trigger input move the model on.
    function void monitor_cycle();
      cycle++;
      if (cycle > cycle_limit) $fatal(1, "%s: time-out after %0d cycles", test_name, cycle);

      if (!vif.rst_n) begin
        if (accepted_edges != 0 || cycle == 1) begin
          npa_txc_model_reset(model);
          clear_state();
        end
        accepted_edges = 0;
      end
      if (!(vif.rst_n && vif.reset_edges >= 2)) return;
      accepted_edges++;

      check_outputs();
      if (cycle == cmd_served_at + 1) begin
        phase_at_action = npa_txc_model_phase(model);
        if ((cmd_data & CmdAbort) != 0) cover_hit($sformatf("abort_in_phase_%0d", phase_at_action));
      end
      monitor_axi();
      if (vif.strobe === 1'b1) last_strobe_cycle = cycle;
      npa_txc_model_step(model, int'(vif.strobe === 1'b1), int'(vif.trig_in === 1'b1));
      cover_cycle();
    endfunction

    function void cover_hit(string name);
      if (cover_count.exists(name)) cover_count[name]++;
      else cover_count[name] = 1;
    endfunction

    // Trigger outcomes, sweep ends and the settings of each fired shot
    function void cover_cycle();
      bit held;
      longint value;
      held = npa_txc_model_held(model) != 0;
      if (held && !held_q) cover_hit("trigger_held");
      held_q = held;
      value = npa_txc_model_overruns(model);
      if (value > overruns_q) cover_hit("trigger_overrun");
      overruns_q = value;
      value = npa_txc_model_accepted(model);
      if (value > accepted_q) cover_hit("trigger_accepted");
      accepted_q = value;
      value = npa_txc_model_sweeps(model);
      if (value > sweeps_q) cover_hit("sweep_end");
      sweeps_q = value;
      if (npa_txc_model_trig(model) != 0) begin
        longint lead;
        longint tail;
        lead = npa_txc_model_shot_value(model, "en_lead");
        tail = npa_txc_model_shot_value(model, "en_tail");
        cover_hit(npa_txc_model_shot_value(model, "align") != 0 ? "fire_aligned" : "fire_unaligned");
        if (lead == 0) cover_hit("en_lead_0");
        if (lead == 63) cover_hit("en_lead_63");
        if (tail == 0) cover_hit("en_tail_0");
        if (tail == 63) cover_hit("en_tail_63");
        if (npa_txc_model_shot_value(model, "select") % 2 == 1) cover_hit("select_odd");
        if (npa_txc_model_shot_value(model, "law") >= nlaw / 2) cover_hit("law_bank_b");
        else cover_hit("law_bank_a");
      end
    endfunction

    // Every element's word and enable, trig_o and irq_o against the model
    function void check_outputs();
      bit dut_quiet;
      int expected_trig;
      int expected_irq;
      checked_cycles++;
      dut_quiet = vif.tx_en == '0 && vif.tx_data == '0;
      if (!dut_quiet) last_active_cycle = cycle;
      if (!dut_quiet || npa_txc_model_quiet(model) == 0) begin
        int data[128];
        int en[128];
        int element;
        int expected_data;
        int expected_en;
        int mismatches;
        for (int e = 0; e < MaxNch; e++) begin
          data[e] = e < nch ? int'(signed'(vif.tx_data[e])) : 0;
          en[e] = e < nch ? int'(vif.tx_en[e] === 1'b1) : 0;
          if (e < nch && data[e] != 0) words_lit++;
          if (e < nch && en[e] != 0) enables_seen++;
        end
        mismatches = npa_txc_model_check(model, data, en, element, expected_data, expected_en);
        if (mismatches != 0) begin
          output_mismatches++;
          if (output_mismatches <= 10) begin
            fail($sformatf({"%0d elements differ (model cycle %0d, last fire %0d); element %0d: ",
                            "expected word %0d en %0d, seen word %0d en %0d"}, mismatches,
                           model_cycle(), npa_txc_model_last_fire(model), element, expected_data,
                           expected_en, data[element], en[element]));
          end
        end
      end
      expected_trig = npa_txc_model_trig(model);
      if (vif.trig_out !== 1'(expected_trig)) begin
        fail($sformatf("trig_o %b, expected %0d (model cycle %0d)", vif.trig_out, expected_trig,
                       model_cycle()));
      end
      if (vif.trig_out === 1'b1) begin
        trig_seen++;
        trig_log.push_back(cycle);
      end
      expected_irq = npa_txc_model_irq(model);
      if (vif.irq !== 1'(expected_irq)) begin
        fail($sformatf("irq_o %b, expected %0d (model cycle %0d)", vif.irq, expected_irq,
                       model_cycle()));
      end
      if (vif.irq === 1'b1) irq_cycles++;
    endfunction

    // A write is served in the cycle after its later AW or W handshake and a
    // read in the cycle after its AR handshake, or two cycles after the B
    // handshake of a write whose later handshake met it. The model takes each access in the
    // cycle in which it is served; its response and read data are compared at
    // the B and R handshakes, and BVALID and RVALID must rise in the next cycle.
    function void monitor_axi();
      bit write_taken;
      if (write_serve_at == cycle) begin
        write_resp_model = npa_txc_model_axi_write(model, int'(aw_addr), int'(w_data), int'(w_strb));
        writes_checked++;
        if ((aw_addr & 'hFFC) == RegCmd) begin
          cmd_served_at = cycle;
          cmd_data = w_data;
          cmd_served_model = npa_txc_model_cycle(model);
        end
      end
      if (read_serve_at == cycle) begin
        int data;
        read_resp_model = npa_txc_model_axi_read(model, int'(ar_addr), data);
        read_data_model = data;
        reads_checked++;
      end

      write_taken = 1'b0;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        if (aw_done) fail("a second write address taken before the first write was served");
        aw_addr = int'(vif.awaddr);
        aw_done = 1'b1;
        write_taken = 1'b1;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (w_done) fail("a second write data beat taken before the first write was served");
        w_data = vif.wdata;
        w_strb = vif.wstrb;
        w_done = 1'b1;
        write_taken = 1'b1;
      end
      if (write_taken && aw_done && w_done) write_serve_at = cycle + 1;
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        if (ar_done) fail("a second read address taken before the first read was served");
        ar_addr = int'(vif.araddr);
        ar_done = 1'b1;
        read_after_write = write_serve_at == cycle + 1;
        read_serve_at = read_after_write ? -1 : cycle + 1;
      end

      if (vif.bvalid === 1'b1 && !bvalid_q) begin
        if (write_serve_at < 0 || cycle != write_serve_at + 1) begin
          fail($sformatf("BVALID rose in cycle %0d, the write was served in %0d", cycle, write_serve_at));
        end
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        if (write_serve_at < 0) begin
          fail("a write response with no write served");
        end else if (int'(vif.bresp) != write_resp_model) begin
          fail($sformatf("write %h data %h strobes %b: expected BRESP %0d, seen %0d", aw_addr,
                         w_data, w_strb, write_resp_model, vif.bresp));
        end
        aw_done = 1'b0;
        w_done = 1'b0;
        if (read_after_write) begin
          read_after_write = 1'b0;
          read_serve_at = cycle + 2;
        end
        write_serve_at = -1;
      end
      bvalid_q = vif.bvalid === 1'b1;

      if (vif.rvalid === 1'b1 && !rvalid_q) begin
        if (read_serve_at < 0 || cycle != read_serve_at + 1) begin
          fail($sformatf("RVALID rose in cycle %0d, the read was served in %0d", cycle, read_serve_at));
        end
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        if (read_serve_at < 0) begin
          fail("read data with no read served");
        end else begin
          if (int'(vif.rresp) != read_resp_model) begin
            fail($sformatf("read %h: expected RRESP %0d, seen %0d", ar_addr, read_resp_model,
                           vif.rresp));
          end
          if (vif.rdata !== 32'(read_data_model)) begin
            fail($sformatf("read %h: expected %h, seen %h", ar_addr, read_data_model, vif.rdata));
          end
        end
        ar_done = 1'b0;
        read_serve_at = -1;
      end
      rvalid_q = vif.rvalid === 1'b1;
    endfunction

    // STROBE DRIVER
    task strobe_loop();
      forever begin
        @(negedge vif.clk);
        drive_strobe();
      end
    endtask

    function void drive_strobe();
      bit strobe;
      strobe = 1'b0;
      if (strobe_run) begin
        strobe = strobe_phase == 0;
        strobe_phase = (strobe_phase + 1) % cps;
      end
      if (cycle + 1 >= strobe_pause_from && cycle + 1 < strobe_pause_until) strobe = 1'b0;
      if (early_strobe_at >= 0 && cycle + 1 >= early_strobe_at && cycle == last_strobe_cycle) begin
        strobe = 1'b1;
        early_strobe_at = -1;
      end
      foreach (strobe_at_model[n]) if (strobe_at_model[n] == npa_txc_model_cycle(model)) strobe = 1'b1;
      vif.strobe = strobe;

      // At a falling edge the model already stands in the cycle being driven.
      if (trig_pulse_left > 0 && --trig_pulse_left == 0) vif.trig_in = 1'b0;
      if (trig_at_model >= 0 && vif.rst_n === 1'b1 && npa_txc_model_cycle(model) == trig_at_model - 3) begin
        vif.trig_in = 1'b1;
        trig_pulse_left = 2;
        trig_at_model = -1;
      end
    endfunction

    // REGISTER PORT DRIVER
    function bit axi_wait();
      return axi_delay_percent > 0 && $urandom_range(99) < axi_delay_percent;
    endfunction

    // Returns a response of -1 when a reset cuts the transfer off.
    task axi_write_raw(input int unsigned addr, input int unsigned data, input bit [3:0] strb,
                       output int resp);
      bit aw_taken;
      bit w_taken;
      int waited;
      @(negedge vif.clk);
      vif.awaddr = 12'(addr);
      vif.wdata = data;
      vif.wstrb = strb;
      vif.bready = 1'b0;
      vif.awvalid = axi_skew <= 0 && !axi_wait();
      vif.wvalid = axi_skew >= 0 && !axi_wait();
      aw_taken = 1'b0;
      w_taken = 1'b0;
      waited = 0;
      resp = -1;
      while (!(aw_taken && w_taken)) begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.awvalid && vif.awready) aw_taken = 1'b1;
        if (vif.wvalid && vif.wready) w_taken = 1'b1;
        @(negedge vif.clk);
        waited++;
        if (aw_taken) vif.awvalid = 1'b0;
        if (w_taken) vif.wvalid = 1'b0;
        if (!aw_taken && !vif.awvalid && waited >= axi_skew && !axi_wait()) vif.awvalid = 1'b1;
        if (!w_taken && !vif.wvalid && waited >= -axi_skew && !axi_wait()) vif.wvalid = 1'b1;
        if (waited > 2000) $fatal(1, "%s: write %h not taken", test_name, addr);
      end
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      if (!vif.rst_n) return;
      vif.bready = !axi_wait();
      waited = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.bvalid && vif.bready) begin
          resp = int'(vif.bresp);
          break;
        end
        @(negedge vif.clk);
        vif.bready = !axi_wait();
        if (++waited > 2000) $fatal(1, "%s: no write response for %h", test_name, addr);
      end
      @(negedge vif.clk);
      vif.bready = 1'b0;
    endtask

    task axi_read_raw(input int unsigned addr, output int unsigned data, output int resp);
      int waited;
      @(negedge vif.clk);
      while (axi_wait()) @(negedge vif.clk);
      vif.araddr = 12'(addr);
      vif.arvalid = 1'b1;
      vif.rready = !axi_wait();
      resp = -1;
      data = 0;
      waited = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.arready) break;
        @(negedge vif.clk);
        vif.rready = !axi_wait();
        if (++waited > 2000) $fatal(1, "%s: read %h not taken", test_name, addr);
      end
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      if (!vif.rst_n) begin
        vif.rready = 1'b0;
        return;
      end
      vif.rready = !axi_wait();
      waited = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = int'(vif.rresp);
          break;
        end
        @(negedge vif.clk);
        vif.rready = !axi_wait();
        if (++waited > 2000) $fatal(1, "%s: no read data for %h", test_name, addr);
      end
      @(negedge vif.clk);
      vif.rready = 1'b0;
    endtask

    // Write and expect the response of the specification; the monitor also
    // compares it with the model.
    task wr(input int unsigned addr, input int unsigned data, input int expect_resp = RespOkay,
            input bit [3:0] strb = 4'hF);
      int resp;
      axi_write_raw(addr, data, strb, resp);
      if (resp != expect_resp) begin
        fail($sformatf("write %h data %h strobes %b: expected response %0d, seen %0d", addr, data,
                       strb, expect_resp, resp));
      end
    endtask

    // A read whose data and response the monitor compares with the model
    task rd(input int unsigned addr, output int unsigned data, input int expect_resp = RespOkay);
      int resp;
      axi_read_raw(addr, data, resp);
      if (resp != expect_resp) begin
        fail($sformatf("read %h: expected response %0d, seen %0d", addr, expect_resp, resp));
      end
    endtask

    task rd_check(input int unsigned addr);
      int unsigned data;
      int resp;
      axi_read_raw(addr, data, resp);
    endtask

    task rd_expect(input int unsigned addr, input int unsigned expected,
                   input int unsigned mask = 32'hFFFF_FFFF);
      int unsigned data;
      rd(addr, data);
      if ((data & mask) != (expected & mask)) begin
        fail($sformatf("read %h: expected %h, seen %h (mask %h)", addr, expected & mask,
                       data & mask, mask));
      end
    endtask

    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // TRIGGER
    task ext_trigger(int high = 4);
      @(negedge vif.clk);
      vif.trig_in = 1'b1;
      repeat (high) @(negedge vif.clk);
      vif.trig_in = 1'b0;
    endtask

    // RESET
    task assert_reset();
      @(negedge vif.clk);
      cover_hit($sformatf("reset_in_phase_%0d", npa_txc_model_phase(model)));
      vif.rst_n = 1'b0;
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.arvalid = 1'b0;
      vif.trig_in = 1'b0;
      #0.1;
      if (vif.tx_en !== '0 || vif.tx_data !== '0 || vif.trig_out !== 1'b0) begin
        fail("an enable, word or trig_o still high after the reset was asserted");
      end
    endtask

    // Reset, then wait for the synchronized reset to end.
    task reset_block(int hold = 4);
      assert_reset();
      repeat (hold) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (3) @(posedge vif.clk);
    endtask

    // WAITS
    task wait_shots(longint count, longint limit = 2_000_000);
      longint target;
      longint deadline;
      target = trig_seen + count;
      deadline = cycle + limit;
      while (trig_seen < target) begin
        @(posedge vif.clk);
        if (cycle > deadline) begin
          fail($sformatf("%0d shots fired of %0d expected", trig_seen - target + count, count));
          return;
        end
      end
    endtask

    // Until the model is disarmed and idle
    task wait_idle(longint limit = 2_000_000);
      longint deadline;
      deadline = cycle + limit;
      while (npa_txc_model_armed(model) != 0 || npa_txc_model_busy(model) != 0) begin
        @(posedge vif.clk);
        if (cycle > deadline) begin
          fail($sformatf("not idle after %0d cycles", limit));
          return;
        end
      end
    endtask

    task expect_no_shot(int count_cycles);
      longint shots_before;
      shots_before = trig_seen;
      wait_cycles(count_cycles);
      if (trig_seen != shots_before) fail("a shot fired where none was expected");
    endtask

    // Every check of the run, then the verdict line.
    task finish();
      int problems;
      problems = npa_txc_model_problems(model);
      if (problems != 0) fail($sformatf("%0d faults of the event sequence in the model", problems));
      if (checked_cycles == 0) fail("no cycle was checked");
      $display("%s: %0d cycles checked, %0d nonzero words, %0d enables, %0d shots", test_name,
               checked_cycles, words_lit, enables_seen, trig_seen);
      $display("%s: %0d writes and %0d reads checked", test_name, writes_checked, reads_checked);
      foreach (cover_count[name]) $display("cover %s %0d", name, cover_count[name]);
      if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
      else $display("FAIL %s seed %0d, %0d failures", test_name, seed, errors);
      npa_txc_model_free(model);
      $finish;
    endtask
  endclass

endpackage
