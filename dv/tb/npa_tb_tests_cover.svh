// COVER CORNER TESTS
task run_cover_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "t_cover_corners": t_cover_corners();
    "t_cover_swap_read": t_cover_swap_read();
    default: found = 1'b0;
  endcase
endtask

// COVER HELPERS
localparam int CoverEarlyStrobes = 4;  // strobes on consecutive cycles in one burst
localparam int CoverSweepBoth = 32'h6 | (1 << 16);  // table 0, banks A and B, one entry

longint cover_irq_rise;  // last cycle in which irq_o rose

task cover_irq_watch();
  bit previous;
  previous = 1'b0;
  forever begin
    @(posedge vif.clk);
    if (vif.irq === 1'b1 && !previous) cover_irq_rise = edge_cycle();
    previous = (vif.irq === 1'b1);
  end
endtask

// First cycle in which the shot fired in cycle fire is no longer in progress.
function longint cover_boundary(longint fire, int start, int len);
  return fire + longint'(start + len + filter_roll - 1 + int'(DMin)) * cps + nbeam;
endfunction

// Read whose R is held by RREADY low for hold cycles of RVALID.
task cover_read_held(input int unsigned addr, input int hold, output int unsigned data,
                     output int resp);
  int held;
  bit ar_done;
  held = 0;
  ar_done = 1'b0;
  resp = -1;
  data = 0;
  @(negedge vif.clk);
  vif.araddr  = addr[AxiAw-1:0];
  vif.arvalid = 1'b1;
  vif.rready  = 1'b0;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n || dut_in_reset) begin
      npa_log::error("testbench: reset during a held read");
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      return;
    end
    if (vif.rvalid && vif.rready) begin
      resp = int'(vif.rresp);
      data = vif.rdata;
      vif.rready <= 1'b0;
      return;
    end
    if (vif.arvalid && vif.arready) begin
      ar_done = 1'b1;
      vif.arvalid <= 1'b0;
    end
    if (vif.rvalid) begin
      held++;
      if (held >= hold) vif.rready <= 1'b1;
    end
  end
endtask

// Write with AW and W presented from cycle at and BREADY high. Returns the
// cycle of the later handshake and the first cycle of BVALID.
task cover_write_at(input int unsigned addr, input int unsigned data, input longint at,
                    output int resp, output longint served, output longint presented);
  bit aw_done;
  bit w_done;
  longint aw_taken;
  longint w_taken;
  corner_until(at);
  aw_done = 1'b0;
  w_done = 1'b0;
  aw_taken = -1;
  w_taken = -1;
  resp = -1;
  served = -1;
  presented = -1;
  vif.awaddr = addr[AxiAw-1:0];
  vif.awvalid = 1'b1;
  vif.wdata = data;
  vif.wstrb = 4'hF;
  vif.wvalid = 1'b1;
  vif.bready = 1'b1;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n || dut_in_reset) begin
      npa_log::error("testbench: reset during a boundary write");
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.bready  <= 1'b0;
      return;
    end
    if (vif.bvalid && presented < 0) presented = edge_cycle();
    if (vif.bvalid && vif.bready) begin
      resp = int'(vif.bresp);
      vif.bready <= 1'b0;
      return;
    end
    if (vif.awvalid && vif.awready) begin
      aw_done  = 1'b1;
      aw_taken = edge_cycle();
      vif.awvalid <= 1'b0;
    end
    if (vif.wvalid && vif.wready) begin
      w_done  = 1'b1;
      w_taken = edge_cycle();
      vif.wvalid <= 1'b0;
    end
    if (aw_done && w_done && served < 0) served = (aw_taken > w_taken) ? aw_taken : w_taken;
  end
endtask

// Read with AR presented from cycle at and RREADY high. Returns the cycle
// of the AR handshake and the first cycle of RVALID.
task cover_read_at(input int unsigned addr, input longint at, output int unsigned data,
                   output int resp, output longint served, output longint presented);
  corner_until(at);
  resp = -1;
  data = 0;
  served = -1;
  presented = -1;
  vif.araddr = addr[AxiAw-1:0];
  vif.arvalid = 1'b1;
  vif.rready = 1'b1;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n || dut_in_reset) begin
      npa_log::error("testbench: reset during a boundary read");
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      return;
    end
    if (vif.rvalid && presented < 0) presented = edge_cycle();
    if (vif.rvalid && vif.rready) begin
      resp = int'(vif.rresp);
      data = vif.rdata;
      vif.rready <= 1'b0;
      return;
    end
    if (vif.arvalid && vif.arready) begin
      served = edge_cycle();
      vif.arvalid <= 1'b0;
    end
  end
endtask

// A running sweep of bank A with a swap to the same configuration pending
// from its first shot, and a bank B access whose response is presented
// early and held by BREADY or RREADY until after the sweep boundary. A
// held response does not keep the swap waiting, so it applies in the
// first idle cycle at position 0 and holds no trigger. Returns the shots
// fired.
task cover_swap_over_access(input int prf, input int entries, input int start, input int len,
                            input int unsigned addr, input int unsigned value, input bit read,
                            output int shots);
  int fires_before;
  longint fire;
  longint release_at;
  longint answered;
  longint boundary;
  longint aw_taken;
  longint w_taken;
  int resp;
  int model_resp;
  int unsigned data;
  wr(RegSweepNext, (entries << 16) | 32'h2, 4'hF, 0);
  wr(RegPrfPeriod, prf, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
  wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
  wr(RegIrqEnable, 1 << IrqSwap, 4'hF, 0);
  cover_irq_rise = -1;
  fires_before   = fires_seen;
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(fires_before + 1, 3 * prf);
  fire = fire_cycles[fire_cycles.size()-1];
  wr(RegCmd, CmdSwap, 4'hF, 0);
  rd_expect(RegStatus, StatusSwapPending, StatusSwapPending, "SWAP_PENDING in mid-sweep");

  release_at = fire + longint'(entries) * prf - 150;
  if (read) begin
    cover_read_held(addr, int'(release_at - edge_cycle()), data, resp);
    answered = edge_cycle();
    if (resp != 0 || data != value) begin
      npa_log::error($sformatf(
                     "held read of %06h over the boundary: RRESP %0d data %08h, expected OKAY and %08h",
                     addr,
                     resp,
                     data,
                     value
                     ));
    end
  end else begin
    corner_write_split(addr, value, edge_cycle() + 4, edge_cycle() + 4,
                       int'(release_at - edge_cycle()) - 8, 1'b1, aw_taken, w_taken, resp,
                       model_resp);
    answered = edge_cycle();
    if (resp != 0) begin
      npa_log::error(
          $sformatf(
          "bank B write served in mid-sweep with its response held: BRESP %0d, expected OKAY", resp
          ));
    end
  end
  if (fires_seen != fires_before + entries) begin
    npa_log::error($sformatf(
                   "%0d shots fired while the access was held, expected %0d",
                   fires_seen - fires_before,
                   entries
                   ));
  end

  // The swap applies in cycle c = boundary and irq_o rises in c + 1.
  boundary = cover_boundary(fire_cycles[fire_cycles.size()-1], start, len);
  if (answered <= boundary + 1) begin
    npa_log::error($sformatf(
                   "testbench: the held %s was taken in cycle %0d, before the boundary in cycle %0d",
                   read ? "read" : "write",
                   answered,
                   boundary
                   ));
  end
  if (cover_irq_rise != boundary + 1) begin
    npa_log::error($sformatf(
                   "swap with a held %s response: irq_o rose in cycle %0d, expected %0d (boundary in cycle %0d, response taken in cycle %0d)",
                   read ? "read" : "write",
                   cover_irq_rise,
                   boundary + 1,
                   boundary,
                   answered
                   ));
  end

  rd_expect(RegStatus, 0, StatusSwapPending, "SWAP_PENDING after the boundary");
  wr(RegCmd, CmdDisarm, 4'hF, 0);
  poll(RegStatus, StatusArmed | StatusState, 0, 4 * prf, "disarm after the swap");
  npa_model_sync(model);
  active_table = 0;
  rd_expect(RegIrqStatus, 1 << IrqSwap, 1 << IrqSwap, "IRQ.SWAP after the boundary");
  rd_expect(RegSweepActive, (entries << 16) | 32'h2, 32'hFFFF_FFFF, "SWEEP_ACTIVE after the swap");
  wr(RegIrqStatus, 1 << IrqSwap, 4'hF, 0);
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  shots = fires_seen - fires_before;
endtask

// A one-entry sweep of bank A with a swap to banks A and B requested in
// its shot, and a bank B access presented offset cycles from the
// predicted boundary. A write is served in cycle h + 2 and a read in cycle
// a + 2, where each is checked against the active configuration. The swap
// waits from that cycle until the response is presented, and an access
// served after the swap finds bank B in use.
task cover_swap_at_boundary(input int start, input int len, input int prf, input bit read,
                            input int offset, input int unsigned addr, input int unsigned value,
                            inout int unsigned stored, output bit waited);
  int fires_before;
  int resp;
  int expected_resp;
  int unsigned data;
  longint fire;
  longint boundary;
  longint taken;
  longint served;
  longint presented;
  longint applied;
  string kind;
  kind = read ? "read" : "write";

  fires_before = fires_seen;
  set_sweep(0, 1'b1, 1'b0, 1);
  wr(RegIrqStatus, 1 << IrqSwap, 4'hF, 0);
  wr(RegSweepNext, CoverSweepBoth, 4'hF, 0);
  wait_fires(fires_before + 1, 2 * prf);
  fire = fire_cycles[fire_cycles.size()-1];
  wr(RegCmd, CmdSwap, 4'hF, 0);
  rd_expect(RegStatus, StatusSwapPending, StatusSwapPending, "SWAP_PENDING in the shot");
  cover_irq_rise = -1;

  boundary = cover_boundary(fire, start, len);
  if (read) cover_read_at(addr, boundary + offset, data, resp, taken, presented);
  else cover_write_at(addr, value, boundary + offset, resp, taken, presented);
  served = taken + 2;
  while (edge_cycle() < boundary + 4 || edge_cycle() < presented + 4) @(posedge vif.clk);

  // EXPECTED ORDER
  waited = served <= boundary && boundary < presented;
  applied = waited ? presented : boundary;
  expected_resp = (applied < served) ? 2 : 0;
  npa_log::info($sformatf(
                "bank B %s presented at boundary %0d: handshake in cycle %0d, served in %0d, response from %0d, boundary %0d, irq_o rose in %0d, response %0d",
                kind,
                offset,
                taken,
                served,
                presented,
                boundary,
                cover_irq_rise,
                resp
                ));
  if (taken < 0 || presented < served) begin
    npa_log::error($sformatf(
                   "bank B %s at boundary %0d: handshake in cycle %0d, response from cycle %0d",
                   kind,
                   offset,
                   taken,
                   presented
                   ));
  end
  if (cover_irq_rise != applied + 1) begin
    npa_log::error($sformatf(
                   "swap at boundary %0d with a bank B %s served in cycle %0d and answered from %0d: irq_o rose in cycle %0d, expected %0d",
                   boundary,
                   kind,
                   served,
                   presented,
                   cover_irq_rise,
                   applied + 1
                   ));
  end
  if (resp != expected_resp) begin
    npa_log::error($sformatf(
                   "bank B %s served in cycle %0d against a boundary in cycle %0d: response %0d, expected %0d",
                   kind,
                   served,
                   boundary,
                   resp,
                   expected_resp
                   ));
  end
  if (read && resp == 0 && data != stored) begin
    npa_log::error($sformatf(
                   "bank B read served in cycle %0d: data %08h, expected %08h", served, data, stored
                   ));
  end
  if (!read && resp == 0) stored = value;

  rd_expect(RegStatus, 0, StatusSwapPending, "SWAP_PENDING after the boundary");
  rd_expect(RegIrqStatus, 1 << IrqSwap, 1 << IrqSwap, "IRQ.SWAP after the boundary");
  rd_expect(RegSweepActive, CoverSweepBoth, 32'hFFFF_FFFF, "SWEEP_ACTIVE after the boundary");
endtask

// Bank A sweep of the given entries with committed settings, and the
// irq_o watch.
task cover_setup(input int start, input int len, input int entries);
  budget = 2500000;
  start_block();
  clear_counters();
  setup_bank_sweep(0, 0, entries, start, len, norm_default, 30, adc_max / 5);
  set_sweep(0, 1'b1, 1'b0, entries);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  rec_duty = 90;
  gate_duty = 90;
  axi_jitter = 0;
  cover_irq_rise = -1;
  fork
    cover_irq_watch();
  join_none
endtask

// Bank B writes or reads whose handshakes step across the predicted
// boundary of one-entry sweeps, from offset first to offset 1. The sweep
// configuration of the given entries is active again at the end. Returns
// the shots fired.
task cover_boundary_sweep(input bit read, input int first, input int start, input int len,
                          input int entries, input int prf, input int unsigned addr,
                          inout int unsigned stored, output int shots);
  int fires_before;
  int waits;
  bit waited;
  waits = 0;
  wr(RegPrfPeriod, prf, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
  wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
  wr(RegIrqEnable, 1 << IrqSwap, 4'hF, 0);
  set_sweep(0, 1'b1, 1'b0, 1);
  fires_before = fires_seen;
  wr(RegCmd, CmdArm, 4'hF, 0);
  for (int offset = first; offset <= 1; offset++) begin
    cover_swap_at_boundary(start, len, prf, read, offset, addr, 64 * (24 + offset) + 5, stored,
                           waited);
    waits += int'(waited);
  end

  wr(RegCmd, CmdDisarm, 4'hF, 0);
  poll(RegStatus, StatusArmed | StatusState, 0, 4 * prf, "disarm after the boundary sweep");
  drain();
  set_sweep(0, 1'b1, 1'b0, entries);
  shots = fires_seen - fires_before;
  if (waits == 0) begin
    npa_log::error($sformatf("no boundary fell inside a served bank B %s", read ? "read" : "write"
                   ));
  end
  rd_expect(addr, stored, 32'hFFFF_FFFF, "bank B word after the boundary accesses");
  wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
endtask

// SWAP AT A BOUNDARY WITH A READ IN PROGRESS
task t_cover_swap_read();
  int start;
  int len;
  int entries;
  int fired;
  int unsigned spare_addr;
  int unsigned stored;
  start = filter_roll + 13;
  len = 64;
  entries = 3;
  cover_setup(start, len, entries);
  spare_addr = law_addr(bank_laws + bank_laws / 2 + 4, 8 * 3);
  stored = 64 * 13 + 7;
  wr(spare_addr, stored, 4'hF, 0);
  cover_boundary_sweep(1'b1, -6, start, len, entries, t_prf_min(start, len) + 400, spare_addr,
                       stored, fired);
  check_end(0, fired, 0, -1);
endtask

// SWAP OVER AN ACCESS, STROBES IN A BURST AND A SATURATED APERTURE GAIN
task t_cover_corners();
  int start;
  int len;
  int entries;
  int prf;
  int shots;
  int spare_law;
  int swap_prf;
  int fired;
  int unsigned spare_addr;
  int unsigned spare_value;
  int unsigned stored;
  start = filter_roll + 13;
  len = 64;
  entries = 3;
  prf = t_prf_min(start, len) + 40;
  shots = 0;
  cover_setup(start, len, entries);

  // SWAP WITH A HELD WRITE, THEN A HELD READ
  // The bank B law is one that no shot uses.
  swap_prf = t_prf_min(start, len) + 400;
  spare_law = bank_laws + bank_laws / 2 + 4;
  spare_addr = law_addr(spare_law, 8 * 3);
  spare_value = 64 * 13 + 7;
  cover_swap_over_access(swap_prf, entries, start, len, spare_addr, spare_value, 1'b0, fired);
  shots += fired;
  rd_expect(spare_addr, spare_value, 32'hFFFF_FFFF, "bank B word written over the boundary");
  cover_swap_over_access(swap_prf, entries, start, len, spare_addr, spare_value, 1'b1, fired);
  shots += fired;
  drain();

  // SWAP AT A BOUNDARY WITH A WRITE IN PROGRESS
  stored = spare_value;
  cover_boundary_sweep(1'b0, -4, start, len, entries, swap_prf, spare_addr, stored, fired);
  shots += fired;

  // STROBE BURST IN MID-RECORD
  // The content of that sweep's records is not specified, so its scene is
  // silent and only framing, counts and ERR.STROBE are checked.
  begin
    int saved_echo[int];
    int saved_noise;
    int whole_before;
    int aborted_before;
    int fires_before;
    longint fire;
    longint record_end;
    foreach (laws[key]) begin
      saved_echo[key]  = laws[key].echo_n;
      laws[key].echo_n = -1;
    end
    saved_noise = adc_noise;
    adc_noise = 0;
    whole_before = rec_sb.whole;
    aborted_before = rec_sb.aborted;
    set_sweep(0, 1'b1, 1'b0, entries);
    wr(RegErr, 32'hFFFF_FFFF, 4'hF, 0);
    wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
    wr(RegPrfPeriod, prf, 4'hF, 0);
    wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
    fires_before = fires_seen;
    wr(RegCmd, CmdArm, 4'hF, 0);
    wait_fires(fires_before + 2, 3 * prf);
    fire = fire_cycles[fire_cycles.size()-1];
    record_end = fire + (start + len + filter_roll + int'(DMin) + 4) * cps;
    while (cycle < fire + (start + int'(DMin) + len / 2) * cps) @(posedge vif.clk);

    adc_run = 1'b0;
    wait_cycles(2 * cps);
    adc_manual = 1'b1;
    vif.adc_data <= '0;
    vif.adc_ovr <= '0;
    vif.adc_strobe <= 1'b1;
    repeat (CoverEarlyStrobes) @(posedge vif.clk);
    vif.adc_strobe <= 1'b0;
    @(posedge vif.clk);
    adc_wait = cps;
    adc_manual = 1'b0;
    adc_run = 1'b1;
    while (cycle < record_end) @(posedge vif.clk);

    rd_expect(RegErr, 1 << ErrStrobe, 1 << ErrStrobe, "ERR.STROBE after a strobe burst in a shot");
    rd_expect(RegIrqStatus, 1 << IrqError, 1 << IrqError, "IRQ.ERROR after a strobe burst");
    poll(RegStatus, StatusArmed | StatusState, 0, (entries + 2) * prf, "sweep with a strobe burst");
    drain();
    if (fires_seen != fires_before + entries) begin
      npa_log::error($sformatf(
                     "%0d shots in the sweep with a strobe burst, expected %0d",
                     fires_seen - fires_before,
                     entries
                     ));
    end
    if (rec_sb.whole - whole_before != entries * nbeam || rec_sb.aborted != aborted_before) begin
      npa_log::error($sformatf(
                     "sweep with a strobe burst: %0d whole and %0d aborted records, expected %0d whole",
                     rec_sb.whole - whole_before,
                     rec_sb.aborted - aborted_before,
                     entries * nbeam
                     ));
    end
    wr(RegErr, 1 << ErrStrobe, 4'hF, 0);
    wr(RegIrqStatus, 1 << IrqError, 4'hF, 0);
    err_allowed |= 1 << ErrStrobe;
    foreach (saved_echo[key]) laws[key].echo_n = saved_echo[key];
    adc_noise = saved_noise;
    shots += entries;

    // The next sweep is whole again.
    whole_before = rec_sb.whole;
    run_single_sweep(prf, (entries + 2) * prf);
    drain();
    shots += entries;
    if (rec_sb.whole - whole_before != entries * nbeam) begin
      npa_log::error($sformatf(
                     "sweep after the strobe burst: %0d whole records, expected %0d",
                     rec_sb.whole - whole_before,
                     entries * nbeam
                     ));
    end
  end

  // APERTURE GAIN PAST FULL SCALE
  // One element at weight 1 with a half-sample delay, so W is 1, and a
  // clipped square wave of four samples a period on it. The interpolator
  // then reaches 5/4 of full scale, and at NORM_SHIFT 0 the normalized
  // sample is 16 v, well past the signed 22-bit range.
  begin
    int element;
    int rec_len;
    int high_samples;
    int low_samples;
    bit [63:0] knot;
    rec_capture_t rec;
    rec_len = 128;

    // Bank A and table 0 leave use while the laws are written.
    set_sweep(1, 1'b0, 1'b1, 0);
    echo_start();
    echo_primary_only = 1'b1;
    set_norm = 0;
    echo_laws(nbeam, 30);
    element = nch / 2;
    for (int ch = 0; ch < nch; ch++) laws[0].apod[ch] = 0;
    laws[0].apod[element] = 1;
    laws[0].normalize = 1'b1;
    add_echo(0, EchoBurst, real'(rec_len) / 2.0, 8.0 * real'(adc_max), 12.0, 0.0, 0.25, 0.0,
             EchoPi / 4.0);
    echo_program(nbeam, 1, 1);
    knot = corner_knot(longint'(laws[0].delay[element]) * KnotDelayOne + KnotDelayOne / 2, 0, 0);
    corner_write_knot(0, 0, element, knot);
    write_settings(start, rec_len, 1, 0, 0, 0, 8);
    commit_settings();
    echo_sweep(1, start, rec_len);
    shots += 1;
    if (find_record(0, 0, 0, rec)) begin
      high_samples = 0;
      low_samples  = 0;
      expectations++;
      for (int n = 0; n < rec.count; n++) begin
        if (rf_sample(rec, n) == 32767) high_samples++;
        if (rf_sample(rec, n) == -32768) low_samples++;
      end
      if (rec.count != rec_len || high_samples < 4 || low_samples < 4) begin
        npa_log::error($sformatf(
                       "one element at weight 1 under a clipped square wave: %0d samples, %0d at +full scale and %0d at -full scale, expected %0d samples and at least 4 of each",
                       rec.count,
                       high_samples,
                       low_samples,
                       rec_len
                       ));
      end
    end
    echoes.delete();
  end

  check_end(0, shots, 0, -1);
endtask
