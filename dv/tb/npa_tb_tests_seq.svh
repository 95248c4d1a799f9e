// SEQUENCER CORNER TESTS
task run_seq_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "t_swap_empty": t_swap_empty();
    "t_abort_tail": t_abort_tail();
    default: found = 1'b0;
  endcase
endtask

// RECORD AND GATE TRACE
int seq_open_beats[MaxNbeam];  // data beats of the open record of each beam
bit [63:0] seq_closing[$];
bit [15:0] seq_closing_user[$];
int seq_closing_beats[$];  // data beats of the record each closing beat ends
int seq_gate_beat[MaxNbeam];
bit [63:0] seq_gate_first[MaxNbeam];
bit seq_gate_any[MaxNbeam];
bit [63:0] seq_gate_head[$];  // beat 0 of every gate result
bit seq_gate_fields[$];  // a bit of beats 1 to 7 is set
int set_len;  // record length of the committed settings

task seq_trace_loop();
  int beam;
  forever begin
    @(posedge vif.clk);
    if (vif.rst_n !== 1'b1 || dut_in_reset) continue;
    if (vif.rec_tvalid === 1'b1 && vif.rec_tready === 1'b1) begin
      beam = int'(vif.rec_tuser[12:10]);
      if (vif.rec_tlast === 1'b1) begin
        seq_closing.push_back(vif.rec_tdata);
        seq_closing_user.push_back(vif.rec_tuser);
        seq_closing_beats.push_back(seq_open_beats[beam]);
        seq_open_beats[beam] = 0;
      end else begin
        seq_open_beats[beam]++;
      end
    end
    if (vif.gate_tvalid === 1'b1 && vif.gate_tready === 1'b1) begin
      beam = int'(vif.gate_tuser[12:10]);
      if (seq_gate_beat[beam] == 0) begin
        seq_gate_first[beam] = vif.gate_tdata;
        seq_gate_any[beam]   = 1'b0;
      end else if (vif.gate_tdata != '0) begin
        seq_gate_any[beam] = 1'b1;
      end
      seq_gate_beat[beam]++;
      if (vif.gate_tlast === 1'b1) begin
        seq_gate_head.push_back(seq_gate_first[beam]);
        seq_gate_fields.push_back(seq_gate_any[beam]);
        seq_gate_beat[beam] = 0;
      end
    end
  end
endtask

// Strobe cycle of the shot's last formed sample, with strobes every CPS cycles.
function longint seq_last_strobe(longint fire_cycle);
  return fire_cycle + longint'(set_start + set_len + filter_roll - 1 + int'(DMin)) * cps;
endfunction

// Closing beats and gate results of the shot since the given trace sizes.
function void seq_check_shot(string what, bit aborted, int closings_from, int gates_from);
  bit [63:0] closing;
  bit [15:0] user;
  bit [63:0] head;
  int beats;
  int count;
  int full_beats;
  int expected_count;
  string counts;
  full_beats = (set_len + 3) / 4;
  counts = "";

  // CLOSING BEATS
  if (seq_closing.size() != closings_from + nbeam) begin
    npa_log::error(
        $sformatf(
        "%s: %0d closing beats, expected %0d", what, seq_closing.size() - closings_from, nbeam));
  end
  for (int i = closings_from; i < seq_closing.size(); i++) begin
    closing = seq_closing[i];
    user = seq_closing_user[i];
    beats = seq_closing_beats[i];
    count = int'(closing[15:0]);
    counts = {counts, $sformatf(" %0d", count)};
    if (closing[33] != aborted || user[9] != aborted) begin
      npa_log::error($sformatf(
                     "%s beam %0d: closing ABORT %0d and tuser TRUNC %0d, expected %0d",
                     what,
                     user[12:10],
                     closing[33],
                     user[9],
                     aborted
                     ));
    end
    if (closing[32] || closing[31:16] != 0) begin
      npa_log::error($sformatf(
                     "%s beam %0d: closing TRUNC %0d LOST %0d with no stall",
                     what,
                     user[12:10],
                     closing[32],
                     closing[31:16]
                     ));
    end
    if (aborted) begin
      expected_count = (4 * beats < set_len) ? 4 * beats : set_len;
      if (count != expected_count || beats > full_beats || closing[35:34] != 0) begin
        npa_log::error($sformatf(
                       "%s beam %0d: aborted record with %0d data beats closed with COUNT %0d OVR %0d CLAMP %0d, expected COUNT %0d and both flags clear",
                       what,
                       user[12:10],
                       beats,
                       count,
                       closing[34],
                       closing[35],
                       expected_count
                       ));
      end
    end else if (count != set_len || beats != full_beats) begin
      npa_log::error($sformatf(
                     "%s beam %0d: record of %0d data beats closed with COUNT %0d, expected %0d and %0d",
                     what,
                     user[12:10],
                     beats,
                     count,
                     full_beats,
                     set_len
                     ));
    end
  end

  npa_log::info($sformatf("%s: closing COUNT%s", what, counts));

  // GATE RESULTS
  if (seq_gate_head.size() != gates_from + nbeam) begin
    npa_log::error(
        $sformatf(
        "%s: %0d gate results, expected %0d", what, seq_gate_head.size() - gates_from, nbeam));
  end
  for (int i = gates_from; i < seq_gate_head.size(); i++) begin
    head = seq_gate_head[i];
    if (head[33] != aborted || int'(head[63:48]) != set_len) begin
      npa_log::error($sformatf(
                     "%s beam %0d: gate result ABORT %0d length %0d, expected %0d and %0d",
                     what,
                     head[10:8],
                     head[33],
                     head[63:48],
                     aborted,
                     set_len
                     ));
    end
    if (aborted && (seq_gate_fields[i] || head[38:34] != 0)) begin
      npa_log::error($sformatf(
                     "%s beam %0d: aborted gate result with gate fields %0d, maxima %0d, OVR %0d, CLAMP %0d, expected all zero",
                     what,
                     head[10:8],
                     seq_gate_fields[i],
                     head[38:36],
                     head[34],
                     head[35]
                     ));
    end
  end
endfunction

// Every change of STATUS until the block is idle and disarmed, with the
// read's cycle from the given write.
task seq_status_trace(longint from, int max_cycles);
  int unsigned status;
  int unsigned previous;
  int resp;
  longint stop;
  previous = 32'hFFFF_FFFF;
  stop = cycle + max_cycles;
  while (cycle < stop) begin
    axi_read_raw(RegStatus, status, resp, 1'b0);
    if (status != previous) begin
      npa_log::info($sformatf(
                    "STATUS %08h in cycle h + %0d of the swap", status, last_ar_cycle + 1 - from));
    end
    previous = status;
    if ((status & (StatusArmed | StatusState | StatusCommitPending)) == 0) break;
  end
endtask

// One receive shot per arm from table 0 entry 0, with external triggers.
task seq_setup(int len);
  int start;
  start   = filter_roll + 13;
  set_len = len;
  make_laws(0, 0, nbeam, 10, 30, 8, adc_max / 5, len, norm_default);
  program_entry(0, 0, 10, 0);
  set_sweep(0, 1'b1, 1'b0, 1);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
  wr(RegIrqStatus, IrqAll, 4'hF, 0);
  fork
    seq_trace_loop();
  join_none
endtask

// A swap to an active SEQ_LEN of zero, requested while a trigger is held
// for a commit at the sweep boundary, disarms the block and drops the
// trigger. In the second pass a swap back to one entry follows before the
// commit applies, and the block stays disarmed. Then it is armed again.
task t_swap_empty();
  longint t_last;
  longint idle;
  longint swap_h;
  int enabled;
  int closings_from;
  int gates_from;
  string what;
  budget = 500000;
  start_block();
  clear_counters();
  seq_setup(int'(RecLenMin));
  enabled = 0;
  for (int ch = 0; ch < nch; ch++) enabled += laws[10].tx_en[ch];

  for (int pass = 0; pass < 2; pass++) begin
    what = (pass == 0) ? "swap to SEQ_LEN 0" : "swap to SEQ_LEN 0 and back to 1";
    closings_from = seq_closing.size();
    gates_from = seq_gate_head.size();
    wr(RegIrqStatus, IrqAll, 4'hF, 0);
    wr(RegCmd, CmdArm, 4'hF, 0);

    // SHOT AND THE EMPTY SWEEP
    pin_trigger(edge_cycle() + 8);
    wait_fires(pass + 1, int'(TSetup) + 4 * cps + 40);
    if (fires_seen != pass + 1) return;
    t_last = seq_last_strobe(fire_cycles[pass]);
    idle = t_last + nbeam;
    axi_jitter = 0;
    wr(RegSweepNext, sweep_word(0, 1'b1, 1'b0, 0), 4'hF, 0);
    if (last_write_h + 2 >= idle) begin
      npa_log::error("testbench: SWEEP_NEXT was written after the shot had ended");
    end
    rd_expect(RegStatus, StatusArmed | (3 << 1), StatusArmed | StatusState,
              "STATUS during the shot");

    // COMMIT AND A HELD TRIGGER
    write_in_cycle(RegFitSpan, 3 - pass, idle);
    if (last_write_h < idle) begin
      npa_log::error(
          $sformatf(
          "testbench: FIT_SPAN written in cycle %0d, before the idle cycle %0d", last_write_h, idle
          ));
    end
    axi_jitter = 0;
    wr(RegCmd, CmdCommit, 4'hF, 0);
    rd_expect(RegStatus, StatusArmed | StatusCommitPending,
              StatusArmed | StatusState | StatusCommitPending | StatusPipeIdle,
              "STATUS with a commit waiting for the pipeline");
    pin_trigger(edge_cycle() + 6);
    rd_expect(RegStatus, StatusArmed | (4 << 1) | StatusCommitPending,
              StatusArmed | StatusState | StatusCommitPending,
              "STATUS with a trigger held for the commit");

    // SWAP
    wr(RegCmd, CmdSwap, 4'hF, 0);
    swap_h = last_write_h;
    rd_expect(RegStatus, 0, StatusArmed | StatusState | StatusSwapPending, $sformatf(
              "STATUS after a %s", what));
    if (pass == 1) begin
      wr(RegSweepNext, sweep_word(0, 1'b1, 1'b0, 1), 4'hF, 0);
      wr(RegCmd, CmdSwap, 4'hF, 0);
    end
    rd_expect(RegSweepActive, sweep_word(0, 1'b1, 1'b0, pass), 32'hFFFF_FFFF, $sformatf(
              "SWEEP_ACTIVE after a %s", what));
    rd_expect(RegIrqStatus, 1 << IrqSwap, 1 << IrqSwap, "IRQ.SWAP");
    seq_status_trace(swap_h, TDrain + 400);
    axi_jitter = 30;
    poll(RegStatus, StatusCommitPending, 0, TDrain + 400, "commit after the swap");
    npa_model_sync(model);
    rd_expect(RegIrqStatus, 1 << IrqCommit, 1 << IrqCommit, "IRQ.COMMIT");
    wait_cycles(TDrain + t_prf_min(set_start, set_len));
    drain();

    // ONE SHOT AND ITS RECORDS
    if (fires_seen != pass + 1) begin
      npa_log::error($sformatf(
                     "%s: %0d shots fired from the trigger that the swap should have dropped",
                     what,
                     fires_seen - pass - 1
                     ));
    end
    if (fire_pulses != enabled * (pass + 1)) begin
      npa_log::error($sformatf(
                     "%s: %0d fire pulses, expected one on each of the %0d enabled channels per shot",
                     what,
                     fire_pulses,
                     enabled
                     ));
    end
    rd_expect(RegCntShots, pass + 1, 32'hFFFF_FFFF, $sformatf("CNT_SHOTS after a %s", what));
    rd_expect(RegCntOverrun, 0, 32'hFFFF_FFFF, $sformatf("CNT_OVERRUN after a %s", what));
    rd_expect(RegStatus, 0, StatusArmed | StatusState | StatusCommitPending, $sformatf(
              "STATUS after the commit that followed a %s", what));
    seq_check_shot($sformatf("shot before a %s", what), 1'b0, closings_from, gates_from);

    // ARM REFUSED, THEN ONE ENTRY AGAIN
    if (pass == 0) begin
      wr(RegCmd, CmdArm, 4'hF, 0);
      rd_expect(RegErr, 1 << ErrArmRefused, 1 << ErrArmRefused, "ERR.ARM_REFUSED");
      rd_expect(RegStatus, 0, StatusArmed, "STATUS.ARMED after a refused arm");
      set_sweep(0, 1'b1, 1'b0, 1);
    end
  end

  // SHOT AFTER ARMING AGAIN
  wr(RegCmd, CmdArm, 4'hF, 0);
  pin_trigger(edge_cycle() + 8);
  wait_fires(3, int'(TSetup) + 4 * cps + 40);
  poll(RegStatus, StatusState, 0, t_prf_min(set_start, set_len) + 200, "shot after arming again");
  wr(RegCmd, CmdDisarm, 4'hF, 0);
  check_end(0, 3, 0, -1);
endtask

// Receive laws of bank B for table 1 entry 0. Channel 0 of every beam reads
// past DLY_MAX at record sample 2, so each record of the shot has a clamped delay.
task seq_clamp_laws(int len);
  int law;
  bit [63:0] word;
  make_laws(1, 0, nbeam, 10, 30, 8, adc_max / 5, len, norm_default);
  for (int b = 0; b < nbeam; b++) begin
    law = bank_laws + b;
    laws[law].junk_knots = 1'b0;
    laws[law].knot_pos[1] = 2;
    laws[law].knot_pos[2] = 3;
    program_law(law);
    for (int k = 1; k <= 2; k++) begin
      for (int ch = 0; ch < nch; ch++) begin
        word = laws[law].knot_word(k, ch);
        if (k == 1 && ch == 0) word = 64'((dly_max + 8) * KnotDelayOne);
        wr(law_addr(law, 8 * (128 * k + ch)), word[31:0], 4'hF, 0);
        wr(law_addr(law, 8 * (128 * k + ch) + 4), word[63:32], 4'hF, 0);
      end
    end
  end
  program_entry(1, 0, bank_laws + 10, bank_laws);
endtask

// CMD.ABORT acted on in each cycle from CPS + 2 cycles before the strobe
// of the shot's last formed sample to NBEAM cycles after it, one shot per
// placement. A trigger in the first cycle in which the shot would be idle
// finds the block disarmed. Two more placements, in the cycle of that strobe
// and one after it, use a shot with an overrange bit on one of its strobes
// and a clamped delay in every record.
task t_abort_tail();
  int first_offset;
  int placements;
  int shots;
  int closings_from;
  int gates_from;
  int offset_seen;
  int offset;
  int unsigned data;
  longint t_last;
  longint served;
  bit aborted;
  bit flagged;
  string kind;
  bit placed[int];
  bit flagged_placed[int];
  first_offset = -(cps + 2);
  placements = nbeam - first_offset + 1 + 2;
  budget = 200000 + longint'(placements) * (t_prf_min(filter_roll + 13, int'(RecLenMin)) + 3000);
  start_block();
  clear_counters();
  seq_setup(int'(RecLenMin));
  seq_clamp_laws(int'(RecLenMin));

  for (int pass = 0; pass < placements; pass++) begin
    flagged = (pass >= placements - 2);
    offset = flagged ? pass - placements + 2 : first_offset + pass;
    kind = "";
    if (flagged) kind = " of a shot with OVR and CLAMP";
    if (flagged && pass == placements - 2) set_sweep(1, 1'b0, 1'b1, 1);
    shots = fires_seen;
    closings_from = seq_closing.size();
    gates_from = seq_gate_head.size();
    wr(RegErr, (1 << ErrClamp) | (1 << ErrOverrange), 4'hF, 0);
    arm_when_ready();
    pin_trigger(edge_cycle() + 8);
    wait_fires(shots + 1, int'(TSetup) + 4 * cps + 40);
    if (fires_seen != shots + 1) return;
    t_last = seq_last_strobe(fire_cycles[shots]);
    if (flagged) ovr_on_strobe(fire_cycles[shots] + longint'(set_start) * cps, 0);

    // ABORT AND A LATE TRIGGER
    fork
      begin
        write_in_cycle(RegCmd, CmdAbort, t_last + offset - 2);
        served = last_write_h;
      end
      pin_trigger(t_last + nbeam);
    join
    offset_seen = int'(served + 2 - t_last);
    if (flagged) flagged_placed[offset_seen] = 1'b1;
    else placed[offset_seen] = 1'b1;
    aborted = (offset_seen <= 0);
    npa_log::info($sformatf(
                  "abort acted on %0d cycles from the last strobe%s: %s expected",
                  offset_seen,
                  kind,
                  aborted ? "aborted records" : "complete records"
                  ));

    // DISARM AND RECORDS
    poll(RegStatus, StatusArmed | StatusState, 0, 4000, "abort near the last strobe");
    rd_model(RegIrqStatus, 1 << IrqAbortEnd, data);
    if (data[IrqAbortEnd] != 1'b1) npa_log::error("IRQ.ABORT_END clear after CMD.ABORT");
    if (flagged) begin
      rd_expect(RegErr, (1 << ErrClamp) | (1 << ErrOverrange),
                (1 << ErrClamp) | (1 << ErrOverrange), "ERR.CLAMP and ERR.OVERRANGE of the shot");
    end
    drain(200);
    if (fires_seen != shots + 1) begin
      npa_log::error($sformatf(
                     "abort %0d cycles from the last strobe: a trigger in cycle t_last + NBEAM fired",
                     offset_seen
                     ));
    end
    seq_check_shot($sformatf("abort %0d cycles from the last strobe%s", offset_seen, kind), aborted,
                   closings_from, gates_from);
    wr(RegIrqStatus, 1 << IrqAbortEnd, 4'hF, 0);
  end

  for (int k = first_offset; k <= nbeam; k++) begin
    if (!placed.exists(k)) begin
      npa_log::error($sformatf("testbench: no abort was acted on %0d cycles from the last strobe", k
                     ));
    end
  end
  for (int k = 0; k <= 1; k++) begin
    if (!flagged_placed.exists(k)) begin
      npa_log::error($sformatf(
                     "testbench: no abort of the shot with OVR and CLAMP was acted on %0d cycles from the last strobe",
                     k
                     ));
    end
  end
  check_end(0, placements, 0, placements);
endtask
