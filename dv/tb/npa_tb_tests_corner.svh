// CORNER TESTS
task run_corner_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "t_abort_idle": t_abort_idle();
    "t_knots": t_knots();
    "t_taper": t_taper();
    "t_tcg_saturate": t_tcg_saturate();
    "t_axi_corners": t_axi_corners();
    "t_strobe_early": t_strobe_early();
    default: found = 1'b0;
  endcase
endtask

// CORNER HELPERS
localparam int CornerTrigSync = 3;  // trig_i first high in cycle c is a trigger in cycle c + 3

int corner_sat_high;  // output samples at the top of their range
int corner_sat_low;
int corner_zero_samples;
bit corner_envelope;

function bit [63:0] corner_knot(longint delay64, longint slope19, longint inc31);
  bit [63:0] word;
  word = '0;
  word[17:0] = delay64[17:0];
  word[38:18] = slope19[20:0];
  word[63:39] = inc31[24:0];
  return word;
endfunction

task corner_write_knot(int law, int knot, int ch, bit [63:0] word);
  wr(law_addr(law, 8 * (128 * knot + ch)), word[31:0], 4'hF, 0);
  wr(law_addr(law, 8 * (128 * knot + ch) + 4), word[63:32], 4'hF, 0);
endtask

// Transmit law of bank A beside receive laws 0 .. receive_laws - 1. Law 20
// where the bank holds it, else the last law of the bank.
function int corner_tx_law(int receive_laws);
  if (receive_laws >= bank_laws)
    $fatal(
        1,
        "[tb] %0d receive laws and a transmit law do not fit a bank of %0d",
        receive_laws,
        bank_laws
    );
  return (receive_laws <= 20 && 20 < bank_laws) ? 20 : bank_laws - 1;
endfunction

// Distance between the first receive laws of successive entries. Entries take
// NBEAM laws each where the bank holds them beside a transmit law. In a smaller
// bank (16 laws at NLAW 32) the entries overlap, and later entries reuse laws
// of earlier ones as other beams.
function int corner_entry_stride(int entries);
  int stride;
  if (entries < 2 || entries * nbeam < bank_laws) return nbeam;
  stride = (bank_laws - 1 - nbeam) / (entries - 1);
  if (stride < 1)
    $fatal(1, "[tb] %0d entries of %0d beams do not fit a bank of %0d", entries, nbeam, bank_laws);
  return (stride < nbeam) ? stride : nbeam;
endfunction

task corner_write_header(int law, int first_word, int last_word);
  for (int w = first_word; w <= last_word; w++)
    wr(law_addr(law, 32'h2200 + 4 * w), laws[law].header_word(w), 4'hF, 0);
endtask

// Wait until the next negative edge lies in the cycle before `at`, so that
// a value driven there is seen in cycle `at`.
task corner_until(longint at);
  @(negedge vif.clk);
  while (edge_cycle() + 1 < at) @(negedge vif.clk);
  if (edge_cycle() + 1 != at) begin
    npa_log::error($sformatf(
                   "testbench: cycle %0d scheduled too late (now %0d)", at, edge_cycle() + 1));
  end
endtask

task corner_pin_trigger(longint trigger_cycle);
  corner_until(trigger_cycle - CornerTrigSync);
  vif.trig_in = 1'b1;
  trig_rise_cycle = trigger_cycle - CornerTrigSync;
  repeat (4) @(negedge vif.clk);
  vif.trig_in = 1'b0;
endtask

// Write whose AW is presented from cycle aw_at and W from cycle w_at, with
// BREADY held low for b_hold cycles of BVALID. The model hears of the write
// once both its address and its data have been taken, which is when the
// block serves it and checks it against the live configuration. With
// to_model clear the caller tells the model.
task corner_write_split(input int unsigned addr, input int unsigned data, input longint aw_at,
                        input longint w_at, input int b_hold, input bit to_model,
                        output longint aw_taken, output longint w_taken, output int resp,
                        output int model_resp);
  bit aw_done;
  bit w_done;
  int held;
  longint first;
  first = (aw_at < w_at) ? aw_at : w_at;
  corner_until(first);
  aw_done = 1'b0;
  w_done = 1'b0;
  held = 0;
  resp = -1;
  model_resp = -1;
  aw_taken = -1;
  w_taken = -1;
  vif.bready = (b_hold == 0);
  forever begin
    if (!aw_done && edge_cycle() + 1 >= aw_at) begin
      vif.awaddr  = addr[AxiAw-1:0];
      vif.awvalid = 1'b1;
    end
    if (!w_done && edge_cycle() + 1 >= w_at) begin
      vif.wdata  = data;
      vif.wstrb  = 4'hF;
      vif.wvalid = 1'b1;
    end
    @(posedge vif.clk);
    if (!vif.rst_n || dut_in_reset) begin
      npa_log::error("testbench: reset during a corner write");
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.bready  <= 1'b0;
      return;
    end
    if (vif.bvalid && vif.bready) begin
      resp = int'(vif.bresp);
      vif.bready <= 1'b0;
      break;
    end
    if (vif.bvalid) begin
      held++;
      if (held >= b_hold) vif.bready <= 1'b1;
    end
    if (vif.awvalid && vif.awready) begin
      aw_done  = 1'b1;
      aw_taken = edge_cycle();
      vif.awvalid <= 1'b0;
      if (w_done && to_model) model_resp = npa_model_axi_write(model, int'(addr), int'(data), 4'hF);
    end
    if (vif.wvalid && vif.wready) begin
      w_done  = 1'b1;
      w_taken = edge_cycle();
      vif.wvalid <= 1'b0;
      if (aw_done && to_model) model_resp = npa_model_axi_write(model, int'(addr), int'(data), 4'hF);
    end
    @(negedge vif.clk);
  end
  if (to_model && resp != model_resp) begin
    npa_log::error($sformatf(
                   "write %06h data %08h (AW cycle %0d, W cycle %0d): BRESP %0d, the model gives %0d",
                   addr,
                   data,
                   aw_taken,
                   w_taken,
                   resp,
                   model_resp
                   ));
  end
endtask

// AW and W in the same cycle, no gaps.
task corner_write_at(input int unsigned addr, input int unsigned data, input longint at,
                     input bit to_model, output longint taken);
  longint aw_taken;
  int resp;
  int model_resp;
  corner_write_split(addr, data, at, at, 0, to_model, aw_taken, taken, resp, model_resp);
  if (resp != 0) npa_log::error($sformatf("write %06h in cycle %0d: BRESP %0d", addr, at, resp));
  if (aw_taken != taken) begin
    npa_log::error($sformatf(
                   "write %06h: AW taken in cycle %0d and W in cycle %0d although both came in cycle %0d",
                   addr,
                   aw_taken,
                   taken,
                   at
                   ));
  end
endtask

// Output samples at the ends of their range, and zero samples, in record data beats.
task corner_sample_watch();
  logic [15:0] sample;
  forever begin
    @(posedge vif.clk);
    if (vif.rec_tvalid && vif.rec_tready && !vif.rec_tlast) begin
      for (int k = 0; k < 4; k++) begin
        sample = vif.rec_tdata[16*k+:16];
        if (corner_envelope ? sample == 16'hFFFF : sample == 16'h7FFF) corner_sat_high++;
        if (!corner_envelope && sample == 16'h8000) corner_sat_low++;
        if (sample == 16'h0000) corner_zero_samples++;
      end
    end
  end
endtask

// The outcome of a scan over consecutive cycles must switch once, from
// `first_outcome` to its complement, inside the scanned window.
function int corner_switch(string what, int offsets[$], bit outcomes[$], bit first_outcome);
  int switch_at;
  switch_at = -1000;
  foreach (outcomes[i]) begin
    if (outcomes[i] != first_outcome && switch_at == -1000) switch_at = offsets[i];
    if (outcomes[i] == first_outcome && switch_at != -1000) begin
      npa_log::error($sformatf(
                     "%s: outcome not monotonic over offsets %p: %p", what, offsets, outcomes));
      return -1000;
    end
  end
  if (switch_at == -1000 || outcomes[0] != first_outcome) begin
    npa_log::error($sformatf("%s: no switch inside offsets %p: %p", what, offsets, outcomes));
    return -1000;
  end
  npa_log::info($sformatf(
                "%s: offsets %p give %p, switch at %0d", what, offsets, outcomes, switch_at));
  return switch_at;
endfunction

// CMD.ABORT as the first command after reset, with nothing ever fired.
task t_abort_idle();
  int start;
  int len;
  int entries;
  int prf;
  budget = 600000;
  start_block();
  wr(RegIrqEnable, 1 << IrqAbortEnd, 4'hF, 0);
  wr(RegCmd, CmdAbort, 4'hF, 0);

  // The sequencer is idle already, so IRQ.ABORT_END rises at once.
  poll(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd, 200, "IRQ.ABORT_END after an idle abort");
  rd_expect(RegStatus, 0, StatusArmed | StatusState | StatusSwapPending | StatusCommitPending,
            "STATUS after an idle abort");
  wait_cycles(2);
  if (vif.irq !== 1'b1) npa_log::error("irq_o low with IRQ.ABORT_END set and enabled");
  wait_cycles(400);
  if (rec_sb.records != 0 || gate_sb.results != 0 || fires_seen != 0) begin
    npa_log::error($sformatf(
                   "an idle abort gave %0d records, %0d gate results and %0d shots",
                   rec_sb.records,
                   gate_sb.results,
                   fires_seen
                   ));
  end
  clear_counters();

  // NORMAL SWEEP
  start = filter_roll + 17;
  len = 96;
  entries = 4;
  prf = t_prf_min(start, len) + 24;
  setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);
  set_sweep(0, 1'b1, 1'b0, entries);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  rec_duty  = 85;
  gate_duty = 85;
  run_single_sweep(prf, (entries + 2) * prf);
  check_end(0, entries, 0, 1);
  if (rec_sb.aborted != 0 || rec_sb.whole != entries * nbeam) begin
    npa_log::error($sformatf(
                   "sweep after an idle abort: %0d whole and %0d aborted records, expected %0d whole",
                   rec_sb.whole,
                   rec_sb.aborted,
                   entries * nbeam
                   ));
  end
endtask

// Knots 1 to 7 inside the record, one sample apart in places, with slopes
// and slope increments, and beam 1 loading each knot one sample after beam 0.
task t_knots();
  int start;
  int len;
  int entries;
  int prf;
  int max_delay;
  int positions[KnotN];
  int law;
  int tx;
  int shift;
  int stride;
  int receive_laws;
  longint delay64;
  longint slope;
  longint inc;
  budget = 900000;
  start_block();
  clear_counters();
  start = filter_roll + 33;
  len = 128;
  entries = 2;
  max_delay = 40;
  prf = t_prf_min(start, len) + 20;
  positions = '{0, 10, 11, 40, 64, 65, 100, 126};
  stride = corner_entry_stride(entries);
  receive_laws = (entries - 1) * stride + nbeam;
  tx = corner_tx_law(receive_laws);
  make_laws(0, 0, receive_laws, tx, max_delay, 8, adc_max / 5, len, norm_default);
  for (int e = 0; e < entries; e++) program_entry(0, e, tx, e * stride);

  // Beams 0 and 1 of each entry get fitted segments. The other laws stay integer.
  axi_jitter = 0;
  for (int e = 0; e < entries; e++) begin
    for (int b = 0; b < nbeam && b < 2; b++) begin
      law   = e * stride + b;
      shift = b;
      if (nbeam == 1) shift = e;
      for (int k = 1; k < KnotN; k++) laws[law].knot_pos[k] = positions[k] + shift;
      corner_write_header(law, 0, 3);

      // The echo no longer lines up on the fitted delays, so gate A takes any signal.
      laws[law].gate_thr[0] = 1;
      corner_write_header(law, 9, 9);
      // The last segment runs on through the roll, up to 96 samples at the
      // longest Hilbert filter, so the delays start 24 samples up to stay
      // clear of the clamp at zero.
      for (int k = 0; k < KnotN; k++) begin
        for (int ch = 0; ch < nch; ch++) begin
          delay64 = 64 * (laws[law].delay[ch] + 24) + $urandom_range(0, 63);
          slope = longint'($urandom_range(0, 1 << 17)) - (1 << 16);
          inc = longint'($urandom_range(0, 1 << 22)) - (1 << 21);
          corner_write_knot(law, k, ch, corner_knot(delay64, slope, inc));
        end
      end
    end
  end
  axi_jitter = 30;
  set_sweep(0, 1'b1, 1'b0, entries);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  rec_duty  = 80;
  gate_duty = 80;
  run_single_sweep(prf, (entries + 2) * prf);
  run_single_sweep(prf, (entries + 2) * prf);
  check_end(0, 2 * entries, 0, 2);
  rd_expect(RegErr, 0, 1 << ErrClamp, "ERR.CLAMP with every delay in range");
endtask

// Aperture growth across lanes, taper widths 1, 4 and 16 elements (and 128,
// which counts as 64), and one-element apertures.
task t_taper();
  int start;
  int len;
  int laws_used;
  int entries;
  int prf;
  int half_max;
  int half_start;
  int grow_samples;
  int variant;
  int tx;
  budget = 900000;
  start_block();
  clear_counters();
  start = filter_roll + 13;
  len = 128;
  laws_used = 8;
  entries = (laws_used + nbeam - 1) / nbeam;
  prf = t_prf_min(start, len) + 20;
  grow_samples = 96;
  tx = corner_tx_law(entries * nbeam);
  make_laws(0, 0, entries * nbeam, tx, 30, 8, adc_max / 4, len, norm_default);
  for (int e = 0; e < entries; e++) program_entry(0, e, tx, e * nbeam);

  // APERTURES
  // The half-width grows from two elements to a quarter of the array by
  // sample 96, so the edge passes over several lanes inside the record.
  half_start = 32;
  half_max   = 16 * nch / 4;
  for (int law = 0; law < entries * nbeam; law++) begin
    variant = law % laws_used;
    laws[law].aperture_en = 1'b1;
    laws[law].aperture_half = half_start;
    laws[law].aperture_max = half_max;
    laws[law].aperture_growth = ((half_max - half_start) * 65536) / grow_samples;
    case (variant)
      0: begin
        laws[law].aperture_taper  = 0;
        laws[law].aperture_center = 16 * (nch / 2) + 5;
      end
      1: begin
        laws[law].aperture_taper  = 2;
        laws[law].aperture_center = 16 * 3 + 8;
      end
      2: begin
        laws[law].aperture_taper  = 4;
        laws[law].aperture_center = 16 * (nch - 4);
      end
      3, 7: begin
        laws[law].aperture_taper = 0;
        laws[law].aperture_half = 0;
        laws[law].aperture_max = 0;
        laws[law].aperture_growth = 0;
        laws[law].aperture_center = (variant == 3) ? 16 * (nch / 3) : 16 * (nch - 1);
      end
      4: begin
        laws[law].aperture_taper  = 2;
        laws[law].aperture_center = 16 * (nch / 2);
        laws[law].aperture_growth = 1 << 19;
      end
      5: begin
        laws[law].aperture_taper  = 4;
        laws[law].aperture_center = 16 * (nch / 4) + 11;
      end
      default: begin
        laws[law].aperture_taper  = 7;
        laws[law].aperture_center = 16 * (nch / 2) + 8;
      end
    endcase
    corner_write_header(law, 4, 6);
  end
  set_sweep(0, 1'b1, 1'b0, entries);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  rec_duty  = 85;
  gate_duty = 85;
  run_single_sweep(prf, (entries + 2) * prf);
  write_settings(start, len, 1, 1, 0, norm_default > 2 ? norm_default - 2 : 0, 8);
  commit_settings();
  run_single_sweep(prf, (entries + 2) * prf);
  check_end(0, 2 * entries, 0, 2);
endtask

// TCG ramps that saturate the gain accumulator at the top and at zero,
// with strong echoes, in RF and in envelope mode.
task t_tcg_saturate();
  int start;
  int len;
  int entries;
  int prf;
  int high[2];
  int low[2];
  int zeros[2];
  budget = 900000;
  start_block();
  clear_counters();
  start = filter_roll + 13;
  len = 256;
  entries = 2;
  prf = t_prf_min(start, len) + 20;
  adc_noise = adc_max / 32;
  setup_bank_sweep(0, 0, entries, start, len, norm_default, 30, adc_max / 3);
  set_sweep(0, 1'b1, 1'b0, entries);

  // GAIN CURVE
  // Point 0 climbs 2.0 per sample from unity and reaches the top near
  // sample 128. Point 1 drops 4.0 per sample from 128.0 and reaches zero
  // by sample 192. Point 2 holds 2.0 to the end.
  wr(RegTcg, 32'h0100_0000, 4'hF, 0);
  wr(RegTcg + 4, 32'h0200_0000, 4'hF, 0);
  wr(RegTcg + 8, 32'h8000_00A0, 4'hF, 0);
  wr(RegTcg + 12, -32'sh0400_0000, 4'hF, 0);
  wr(RegTcg + 16, 32'h0200_00DC, 4'hF, 0);
  wr(RegTcg + 20, 32'h0, 4'hF, 0);
  for (int j = 3; j < 16; j++) begin
    wr(RegTcg + 8 * j, 32'h0000_FFFF, 4'hF, 0);
    wr(RegTcg + 8 * j + 4, 32'h0, 4'hF, 0);
  end
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  rec_duty  = 90;
  gate_duty = 90;
  fork
    corner_sample_watch();
  join_none
  for (int mode = 0; mode < 2; mode++) begin
    write_settings(start, len, 1, mode, 0, norm_default, 8);
    commit_settings();
    corner_sat_high = 0;
    corner_sat_low = 0;
    corner_zero_samples = 0;
    corner_envelope = (mode == 1);
    run_single_sweep(prf, (entries + 2) * prf);
    drain();
    high[mode]  = corner_sat_high;
    low[mode]   = corner_sat_low;
    zeros[mode] = corner_zero_samples;
    npa_log::info($sformatf(
                  "%s: %0d samples at the top, %0d at the bottom, %0d zero",
                  mode ? "envelope" : "RF",
                  high[mode],
                  low[mode],
                  zeros[mode]
                  ));
  end
  check_end(0, 2 * entries, 0, 2);
  if (high[0] == 0 || low[0] == 0 || high[1] == 0) begin
    npa_log::error("the gained echoes did not reach the ends of the output range in both modes");
  end
  if (zeros[0] < 16 * entries * nbeam || zeros[1] < 16 * entries * nbeam) begin
    npa_log::error("the gain held at zero left fewer zero samples than expected");
  end
endtask

// A read and a write presented in one cycle, back to back. Every pair is taken
// in the cycle it is presented, the write is answered first, and the read
// returns the value the model gives after the write. With b_hold, BREADY stays
// low for that many cycles after BVALID rises, and the read waits for the B
// handshake.
task axi_read_with_write(int pairs, int b_hold);
  int unsigned values[$];
  for (int pair = 0; pair < pairs; pair++) begin
    values.push_back($urandom() & 32'h000F_FFFF);
  end
  vif.bready = 1'b0;
  vif.rready = 1'b1;
  foreach (values[pair]) begin
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    longint presented;
    longint b_cycle;
    longint r_cycle;
    longint bvalid_cycle;
    int b_resp;
    int r_resp;
    int unsigned data;
    int model_data;
    int model_resp;
    int n;
    vif.awaddr  = RegPrfPeriod;
    vif.awvalid = 1'b1;
    vif.wdata   = values[pair];
    vif.wstrb   = 4'hF;
    vif.wvalid  = 1'b1;
    vif.araddr  = RegPrfPeriod;
    vif.arvalid = 1'b1;
    vif.bready  = b_hold == 0;
    presented = edge_cycle() + 1;
    aw_done = 1'b0;
    w_done = 1'b0;
    ar_done = 1'b0;
    b_done = 1'b0;
    r_done = 1'b0;
    b_cycle = 0;
    r_cycle = 0;
    bvalid_cycle = -1;
    b_resp = -1;
    r_resp = -1;
    data = 0;
    n = 0;
    while (!(b_done && r_done) && n < 200) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
        if (edge_cycle() != presented) begin
          npa_log::error($sformatf("pair %0d: AW taken in cycle %0d, presented in cycle %0d",
                                   pair, edge_cycle(), presented));
        end
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
        if (edge_cycle() != presented) begin
          npa_log::error($sformatf("pair %0d: W taken in cycle %0d, presented in cycle %0d",
                                   pair, edge_cycle(), presented));
        end
      end
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        vif.arvalid <= 1'b0;
        if (edge_cycle() != presented) begin
          npa_log::error($sformatf("pair %0d: AR taken in cycle %0d, presented in cycle %0d",
                                   pair, edge_cycle(), presented));
        end
      end
      if (vif.bvalid && bvalid_cycle < 0) bvalid_cycle = edge_cycle();
      if (vif.bvalid && vif.bready && !b_done) begin
        b_done  = 1'b1;
        b_cycle = edge_cycle();
        b_resp  = int'(vif.bresp);
        vif.bready <= 1'b0;
      end else if (vif.bvalid && !b_done && edge_cycle() - bvalid_cycle + 1 >= b_hold) begin
        vif.bready <= 1'b1;
      end
      if (vif.rvalid && !b_done) begin
        npa_log::error($sformatf("pair %0d: RVALID in cycle %0d before the B handshake of the write",
                                 pair, edge_cycle()));
      end
      if (vif.rvalid && vif.rready && !r_done) begin
        r_done  = 1'b1;
        r_cycle = edge_cycle();
        r_resp  = int'(vif.rresp);
        data    = vif.rdata;
      end
      n++;
    end
    @(negedge vif.clk);
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready  = 1'b0;
    model_resp = npa_model_axi_write(model, int'(RegPrfPeriod), int'(values[pair]), 4'hF);
    if (b_done && b_resp != model_resp) begin
      npa_log::error($sformatf("pair %0d: BRESP %0d, the model gives %0d", pair, b_resp, model_resp));
    end
    model_resp = npa_model_axi_read(model, int'(RegPrfPeriod), model_data);
    if (!(b_done && r_done)) begin
      npa_log::error($sformatf("pair %0d (BREADY held %0d cycles): no response within 200 cycles",
                               pair, b_hold));
    end else begin
      if (r_resp != model_resp) begin
        npa_log::error($sformatf("pair %0d: RRESP %0d, the model gives %0d", pair, r_resp, model_resp));
      end
      if (data != int'(model_data)) begin
        npa_log::error($sformatf(
                       "pair %0d (BREADY held %0d cycles): read with the write %08h in one cycle returned %08h, the model gives %08h",
                       pair, b_hold, values[pair], data, model_data));
      end
      if (r_cycle <= b_cycle) begin
        npa_log::error($sformatf("pair %0d: R handshake in cycle %0d, not after the B handshake in cycle %0d",
                                 pair, r_cycle, b_cycle));
      end
    end
  end
  vif.rready = 1'b0;
endtask

// Requests that meet in one cycle, AXI ordering, a law write across a swap
// boundary, and law numbers taken modulo NLAW.
task t_axi_corners();
  int start;
  int len;
  int prf;
  int offsets[$];
  bit outcomes[$];
  int arm_last;
  int disarm_first;
  longint taken;
  longint aw_taken;
  longint w_taken;
  longint fire;
  longint trigger;
  int resp;
  int model_resp;
  int unsigned data;
  int fires_before;
  bit [63:0] knot;
  int spare_law;
  budget = 1500000;
  start_block();
  clear_counters();
  start = filter_roll + 13;
  len   = 64;
  prf   = ((t_prf_min(start, len) + 40 + cps - 1) / cps) * cps;
  setup_bank_sweep(0, 0, 2, start, len, norm_default, 30, adc_max / 5);
  setup_bank_sweep(1, 1, 2, start, len, norm_default, 30, adc_max / 5);
  set_sweep(0, 1'b1, 1'b0, 1);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  axi_jitter = 0;

  // WRITE WITH ITS ADDRESS ALONE WHILE A READ WAITS
  corner_until(edge_cycle() + 4);
  vif.awaddr  = RegPrfPeriod;
  vif.awvalid = 1'b1;
  vif.araddr  = RegPrfPeriod;
  vif.arvalid = 1'b1;
  vif.bready  = 1'b1;
  vif.rready  = 1'b1;
  begin
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    longint b_cycle;
    longint r_cycle;
    int n;
    aw_done = 1'b0;
    w_done = 1'b0;
    ar_done = 1'b0;
    b_done = 1'b0;
    r_done = 1'b0;
    b_cycle = 0;
    r_cycle = 0;
    n = 0;
    while (!(b_done && r_done) && n < 200) begin
      if (n == 6) begin
        vif.wdata  = 32'h0000_1234;
        vif.wstrb  = 4'hF;
        vif.wvalid = 1'b1;
      end
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        vif.arvalid <= 1'b0;
      end
      if (vif.bvalid && vif.bready && !b_done) begin
        b_done  = 1'b1;
        b_cycle = edge_cycle();
        resp    = int'(vif.bresp);
        vif.bready <= 1'b0;
      end
      if (vif.rvalid && vif.rready && !r_done) begin
        r_done  = 1'b1;
        r_cycle = edge_cycle();
        data    = vif.rdata;
        vif.rready <= 1'b0;
      end
      @(negedge vif.clk);
      n++;
    end
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    model_resp  = npa_model_axi_write(model, int'(RegPrfPeriod), 32'h1234, 4'hF);
    if (!(b_done && r_done)) begin
      npa_log::error("write with a late W and a waiting read: no response within 200 cycles");
    end else begin
      if (resp != 0) npa_log::error($sformatf("write with a late W: BRESP %0d", resp));
      if (data != 32'h1234) begin
        npa_log::error(
            $sformatf(
            "read waiting behind a write with a late W: %08h, expected the new value 00001234", data
            ));
      end
      if (r_cycle < b_cycle) begin
        npa_log::error(
            $sformatf(
            "read answered in cycle %0d, before the waiting write in cycle %0d", r_cycle, b_cycle));
      end
    end
  end
  // READ AND WRITE IN ONE CYCLE, BACK TO BACK
  axi_read_with_write(4, 0);
  axi_read_with_write(4, 5);
  wr(RegPrfPeriod, 0, 4'hF, 0);

  // TRIGGER AND ARM IN ONE CYCLE
  // Neither the spec nor the ports pin the cycle a CMD write takes effect,
  // so both commands are scanned over the cycles around an external
  // trigger. With the same write latency L for ARM and DISARM, the last
  // ARM offset that fires is -L-1 and the first DISARM offset that fires
  // is -L+1, and the gap of two holds only if the trigger is ignored in
  // the effect cycle of each command.
  wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
  for (int off = -8; off <= 2; off++) begin
    trigger = edge_cycle() + 40;
    fires_before = fires_seen;
    fork
      corner_pin_trigger(trigger);
    join_none
    corner_write_at(RegCmd, CmdArm, trigger + off, 1'b1, taken);
    wait_cycles(int'(TSetup) + 2 * cps + 8);
    offsets.push_back(int'(taken - trigger));
    outcomes.push_back(fires_seen > fires_before);
    wr(RegCmd, CmdDisarm, 4'hF, 0);
    poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "idle after an ARM scan point");
  end
  arm_last = corner_switch("ARM against a trigger", offsets, outcomes, 1'b1) - 1;

  // TRIGGER AND DISARM IN ONE CYCLE
  // The model hears of the DISARM once the fire is known, because it
  // fires only while armed.
  offsets.delete();
  outcomes.delete();
  for (int off = -6; off <= 4; off++) begin
    wr(RegCmd, CmdArm, 4'hF, 0);
    trigger = edge_cycle() + 40;
    fires_before = fires_seen;
    fork
      corner_pin_trigger(trigger);
    join_none
    corner_write_at(RegCmd, CmdDisarm, trigger + off, 1'b0, taken);
    wait_cycles(int'(TSetup) + 2 * cps + 8);
    void'(npa_model_axi_write(model, int'(RegCmd), int'(CmdDisarm), 4'hF));
    offsets.push_back(int'(taken - trigger));
    outcomes.push_back(fires_seen > fires_before);
    poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "idle after a DISARM scan point");
  end
  disarm_first = corner_switch("DISARM against a trigger", offsets, outcomes, 1'b0);
  if (arm_last > -1000 && disarm_first > -1000 && disarm_first - arm_last != 2) begin
    npa_log::error($sformatf(
                   "last ARM offset that fired %0d, first DISARM offset that fired %0d: a gap of %0d, expected 2 (trigger ignored in the effect cycle of both)",
                   arm_last,
                   disarm_first,
                   disarm_first - arm_last
                   ));
  end
  drain();
  clear_counters();

  // CNT_SHOTS CLEARED IN THE CYCLE A SHOT COUNTS
  // The internal timer period is a multiple of CPS, so every shot fires
  // exactly one period after the one before, as trig_o shows. The clear is
  // scanned over the cycles around each fire. The counter must read 1
  // while the clear comes no later than the count, then 0, and never
  // anything else.
  offsets.delete();
  outcomes.delete();
  wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
  wr(RegPrfPeriod, prf, 4'hF, 0);
  fires_before = fires_seen;
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(fires_before + 1, 3 * prf);
  for (int off = -6; off <= 6; off++) begin
    fire = fire_cycles[fire_cycles.size()-1] + prf;
    corner_write_at(RegCntShots, 0, fire + off, 1'b1, taken);
    while (cycle < fire + 40) @(posedge vif.clk);
    if (fire_cycles[fire_cycles.size()-1] != fire) begin
      npa_log::error($sformatf(
                     "testbench: shot fired in cycle %0d, predicted %0d",
                     fire_cycles[fire_cycles.size()-1],
                     fire
                     ));
    end
    rd(RegCntShots, data, 0, 1'b0);
    if (data > 1) begin
      npa_log::error($sformatf(
                     "CNT_SHOTS cleared in cycle %0d of a shot fired in cycle %0d reads %0d, expected 0 or 1",
                     taken,
                     fire,
                     data
                     ));
    end
    offsets.push_back(int'(taken - fire));
    outcomes.push_back(data == 1);
  end
  void'(corner_switch("CNT_SHOTS clear against a fire", offsets, outcomes, 1'b1));
  wr(RegCmd, CmdDisarm, 4'hF, 0);
  poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "idle after the counter scan");
  wr(RegPrfPeriod, 0, 4'hF, 0);
  drain();
  clear_counters();

  // W1C OF ERR.STROBE IN THE CYCLE A STROBE SETS IT AGAIN
  // Strobes are driven by hand, two in a row, so the second one sets
  // ERR.STROBE in a known cycle. The bit must read 1 while the clear
  // comes no later than the set, then 0.
  offsets.delete();
  outcomes.delete();
  adc_run = 1'b0;
  wait_cycles(2 * cps);
  adc_manual = 1'b1;
  for (int off = -5; off <= 5; off++) begin
    longint early;
    early = edge_cycle() + 30;
    fork
      begin
        corner_until(early - 1);
        vif.adc_strobe = 1'b1;
        @(negedge vif.clk);
        @(negedge vif.clk);
        vif.adc_strobe = 1'b0;
      end
    join_none
    corner_write_at(RegErr, 1 << ErrStrobe, early + off, 1'b1, taken);
    wait_cycles(2 * cps + 4);
    rd(RegErr, data, 0, 1'b0);
    offsets.push_back(int'(taken - early));
    outcomes.push_back(data[ErrStrobe]);
  end
  vif.adc_strobe = 1'b0;
  adc_wait = cps;
  adc_manual = 1'b0;
  adc_run = 1'b1;
  void'(corner_switch("ERR.STROBE clear against a set", offsets, outcomes, 1'b1));
  wr(RegErr, 1 << ErrStrobe, 4'hF, 0);
  wr(RegIrqStatus, 1 << IrqError, 4'hF, 0);
  err_allowed |= 1 << ErrStrobe;

  // LAW WRITE IN PROGRESS AT A SWAP BOUNDARY
  // Bank A runs a sweep of two shots with a swap to bank B pending. A write
  // to a bank B law sends its address in the last shot and its data after
  // that shot has ended. The write is served only once its data is taken,
  // and the swap does not wait for it, so the write meets bank B in use and
  // is refused. The law is one that no shot uses, and the word keeps the
  // value written while bank B was idle.
  axi_jitter = 0;
  spare_law = bank_laws + bank_laws / 2 + 4;
  wr(law_addr(spare_law, 8 * 3), 64 * 9 + 1, 4'hF, 0);
  wr(law_addr(spare_law, 8 * 4), 64 * 11 + 2, 4'hF, 0);
  set_sweep(0, 1'b1, 1'b0, 2);
  wr(RegSweepNext, (2 << 16) | 32'h4 | 1, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
  wr(RegPrfPeriod, prf, 4'hF, 0);
  fires_before = fires_seen;
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(fires_before + 1, 3 * prf);
  wr(RegCmd, CmdSwap, 4'hF, 0);
  wait_fires(fires_before + 2, 3 * prf);
  fire = fire_cycles[fire_cycles.size()-1];
  knot = corner_knot(64 * 17 + 5, 0, 0);
  corner_write_split(law_addr(spare_law, 8 * 3), knot[31:0], fire + 100,
                     fire + (start + len + filter_roll + int'(DMin)) * cps + 200, 0, 1'b1, aw_taken,
                     w_taken, resp, model_resp);
  npa_log::info($sformatf(
                "law write across the boundary: AW taken in cycle %0d, W in cycle %0d, shot fired in cycle %0d, BRESP %0d",
                aw_taken,
                w_taken,
                fire,
                resp
                ));
  if (aw_taken > fire + 200) begin
    npa_log::info(
        "the block took the address only with its data, so that write was not in progress at the boundary");
  end
  if (resp != 2) begin
    npa_log::error($sformatf(
                   "law write whose data came after the boundary: BRESP %0d, expected SLVERR because the swap had put its bank in use",
                   resp
                   ));
  end
  poll(RegStatus, StatusArmed | StatusState | StatusSwapPending, 0, 4 * prf,
       "swap after the law write");
  npa_model_sync(model);
  active_table = 1;
  rd_expect(RegSweepActive, (2 << 16) | 32'h4 | 1, 32'hFFFF_FFFF, "SWEEP_ACTIVE after the swap");

  // The same with bank B running and the response of a bank A write held
  // until after the boundary. This write is served in the shot, so the swap
  // waits for its response and the write passes.
  wr(RegSweepNext, (2 << 16) | 32'h2, 4'hF, 0);
  fires_before = fires_seen;
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(fires_before + 1, 3 * prf);
  wr(RegCmd, CmdSwap, 4'hF, 0);
  wait_fires(fires_before + 2, 3 * prf);
  fire = fire_cycles[fire_cycles.size()-1];
  laws[0].delay[2] = laws[0].delay[2] + 3;
  knot = laws[0].knot_word(0, 2);
  corner_write_split(law_addr(0, 8 * 2), knot[31:0], fire + 100, fire + 100,
                     (start + len + filter_roll + int'(DMin)) * cps + 200, 1'b1, aw_taken, w_taken,
                     resp, model_resp);
  if (resp != 0) npa_log::error($sformatf("law write served before the boundary: BRESP %0d", resp));
  poll(RegStatus, StatusArmed | StatusState | StatusSwapPending, 0, 4 * prf,
       "swap after the held response");
  npa_model_sync(model);
  active_table = 0;
  run_single_sweep(prf, 4 * prf);

  // DATA BEFORE ADDRESS ACROSS A SWAP BOUNDARY
  // Bank A runs again with a swap to bank B pending. The data of a bank B
  // write comes in the last shot and its address after the shot, so the
  // write is served after the swap and is refused.
  wr(RegSweepNext, (2 << 16) | 32'h4 | 1, 4'hF, 0);
  fires_before = fires_seen;
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(fires_before + 1, 3 * prf);
  wr(RegCmd, CmdSwap, 4'hF, 0);
  wait_fires(fires_before + 2, 3 * prf);
  fire = fire_cycles[fire_cycles.size()-1];
  knot = corner_knot(64 * 19 + 7, 0, 0);
  corner_write_split(law_addr(spare_law, 8 * 4), knot[31:0],
                     fire + (start + len + filter_roll + int'(DMin)) * cps + 200, fire + 100, 0,
                     1'b1, aw_taken, w_taken, resp, model_resp);
  npa_log::info($sformatf(
                "law write with W first: W taken in cycle %0d, AW in cycle %0d, shot fired in cycle %0d, BRESP %0d",
                w_taken,
                aw_taken,
                fire,
                resp
                ));
  if (resp != 2) begin
    npa_log::error($sformatf(
                   "law write whose address came after the boundary: BRESP %0d, expected SLVERR because the swap had put its bank in use",
                   resp
                   ));
  end
  poll(RegStatus, StatusArmed | StatusState | StatusSwapPending, 0, 4 * prf,
       "swap before the late address");
  npa_model_sync(model);
  active_table = 1;

  // Back to bank A, so that bank B can be read.
  set_sweep(0, 1'b1, 1'b0, 2);
  rd_expect(law_addr(spare_law, 8 * 3), 64 * 9 + 1, 32'hFFFF_FFFF,
            "law word after a write refused at the boundary");
  rd_expect(law_addr(spare_law, 8 * 4), 64 * 11 + 2, 32'hFFFF_FFFF,
            "law word after a write with late address refused at the boundary");

  // LAW NUMBERS MODULO NLAW
  // Only a build with NLAW below 256 can hold a table entry at or above NLAW.
  if (nlaw < 256) begin
    program_entry(1, 0, bank_laws - 8 + nlaw, nlaw);
    program_entry(1, 1, bank_laws + bank_laws - 8 + nlaw, bank_laws + nlaw + 1);
    set_sweep(1, 1'b1, 1'b1, 2);
    run_single_sweep(prf, 4 * prf);
    rd_expect(RegCntSkipped, 0, 32'hFFFF_FFFF, "CNT_SKIPPED with law numbers above NLAW");
  end else begin
    npa_log::info("NLAW is 256, so no table entry lies at or above it");
  end
  wr(RegErr, 1 << ErrStrobe, 4'hF, 0);
  check_end(0, -1, 0, -1);
endtask

// A strobe one cycle early in the middle of a record.
task t_strobe_early();
  int start;
  int len;
  int entries;
  int prf;
  int saved_noise;
  int saved_echo[int];
  int early_entry;
  longint fire;
  longint record_end;
  int whole_before;
  int records_before;
  budget = 800000;
  start_block();
  clear_counters();
  start = filter_roll + 13;
  len = 96;
  entries = 4;
  early_entry = 2;
  prf = t_prf_min(start, len) + 40;
  adc_noise = adc_max / 64;
  setup_bank_sweep(0, 0, entries, start, len, norm_default, 30, adc_max / 5);
  set_sweep(0, 1'b1, 1'b0, entries);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  rec_duty  = 85;
  gate_duty = 85;

  // SILENT SHOT
  // The content of the shot with the early strobe is not specified. Its
  // scene is silent, so every reading of that strobe gives zero samples,
  // and the comparison checks only the framing and the closing beats.
  wr(RegPrfPeriod, prf, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(early_entry, 3 * prf);
  saved_noise = adc_noise;
  for (int b = 0; b < nbeam; b++) begin
    saved_echo[early_entry+b]  = laws[early_entry+b].echo_n;
    laws[early_entry+b].echo_n = -1;
  end
  adc_noise = 0;
  wait_fires(early_entry + 1, 2 * prf);
  foreach (saved_echo[key]) laws[key].echo_n = saved_echo[key];
  fire = fire_cycles[early_entry];
  record_end = fire + (start + len + filter_roll + int'(DMin) + 4) * cps;
  records_before = rec_sb.records;
  whole_before = rec_sb.whole;

  // The next strobe comes CPS - 1 cycles after the one before.
  while (cycle < fire + (start + int'(DMin) + len / 2) * cps) @(posedge vif.clk);
  adc_extra = -1;
  while (cycle < record_end) @(posedge vif.clk);
  adc_noise = saved_noise;
  rd_expect(RegErr, 1 << ErrStrobe, 1 << ErrStrobe, "ERR.STROBE after an early strobe in a shot");
  rd_expect(RegIrqStatus, 1 << IrqError, 1 << IrqError, "IRQ.ERROR after an early strobe");
  poll(RegStatus, StatusArmed | StatusState, 0, (entries + 2) * prf, "sweep with an early strobe");
  drain();
  wr(RegErr, 1 << ErrStrobe, 4'hF, 0);
  wr(RegIrqStatus, 1 << IrqError, 4'hF, 0);
  err_allowed |= 1 << ErrStrobe;

  // LATER SHOTS
  run_single_sweep(prf, (entries + 2) * prf);
  check_end(0, 2 * entries, 0, 2);
  if (rec_sb.whole != 2 * entries * nbeam || rec_sb.aborted != 0) begin
    npa_log::error($sformatf(
                   "%0d whole and %0d aborted records, expected %0d whole",
                   rec_sb.whole,
                   rec_sb.aborted,
                   2 * entries * nbeam
                   ));
  end
endtask
