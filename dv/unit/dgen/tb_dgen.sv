// Unit testbench of the delay generator, checked against the C++ reference.
module tb_dgen
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned DLY_DEPTH      = 1024,
    parameter int unsigned NLAW           = 256
);

  localparam int unsigned AddrW = $clog2(DLY_DEPTH);
  localparam int Cps = int'(CLK_PER_SAMPLE);
  localparam int Nbeam = int'(NBEAM);
  localparam int Nch = int'(NCH);
  localparam int FlatAddrW = MaxNch * 12;
  localparam int FlatNibbleW = MaxNch * 4;
  localparam int FlatWeightW = MaxNch * WeightW;
  localparam int MaxPrinted = 20;
  localparam int DrainLimit = 64;  // cycles that outstanding slots may take to leave
  localparam int Roll = int'(roll(CLK_PER_SAMPLE));
  localparam int StartMin = Roll;

  // SHOT PLAN FIELDS, as the reference fills them
  localparam int InfoStart = 0;
  localparam int InfoLength = 1;
  localparam int InfoFireWall = 2;
  localparam int InfoTxLaw = 3;
  localparam int InfoGap = 4;  // 0 waits for the pipeline to drain
  localparam int InfoFireOffset = 5;
  localparam int InfoSlots = 6;  // data slots before an abort, -1 for all
  localparam int InfoSetupAbort = 7;  // setup cycle at which the setup stops, -1 for none
  localparam int InfoResetAfter = 8;  // data slots before a reset, -1 for none
  localparam int InfoResetCycles = 9;
  localparam int InfoAbortMarker = 10;
  localparam int InfoSweepEnds = 11;
  localparam int InfoOvr = 12;
  localparam int InfoLaw = 16;  // eight entries

  // REFERENCE AND STIMULUS
  import "DPI-C" function int dgen_tb_init(
    input int nch,
    input int nbeam,
    input int cps,
    input int dly_depth,
    input int nlaw,
    input int seed,
    input string tests
  );
  import "DPI-C" function int dgen_tb_shot_count();
  import "DPI-C" function void dgen_tb_load_shot(input int index);
  import "DPI-C" function void dgen_tb_shot(
    input  int index,
    output int info [32]
  );
  import "DPI-C" function int dgen_tb_event_count(input int index);
  import "DPI-C" function void dgen_tb_event(
    input int index,
    input int event_index,
    output int info[InfoGap]
  );
  import "DPI-C" function int dgen_tb_header_word(
    input int law,
    input int word
  );
  import "DPI-C" function int dgen_tb_txap(
    input int law,
    input int lane
  );
  import "DPI-C" function longint dgen_tb_knot(
    input int law,
    input int knot,
    input int lane
  );
  import "DPI-C" function int dgen_mon_setup(
    input int     cycle,
    input longint laws
  );
  import "DPI-C" function int dgen_mon_fire(
    input int cycle,
    input int fire_wall,
    input int start_delay
  );
  import "DPI-C" function int dgen_mon_slot(
    input int cycle,
    input int tag
  );
  import "DPI-C" function int dgen_mon_knot_read(
    input int cycle,
    input int law,
    input int idx
  );
  import "DPI-C" function int dgen_mon_output(
    input int                   cycle,
    input int                   rd_valid,
    input int                   tag,
    input bit [  FlatAddrW-1:0] addr,
    input bit [FlatNibbleW-1:0] zero,
    input bit [FlatNibbleW-1:0] phase,
    input bit [FlatWeightW-1:0] weight
  );
  import "DPI-C" function int dgen_mon_clamp_event(input int cycle);
  import "DPI-C" function int dgen_mon_wsum(
    input int cycle,
    input int tag,
    input int wsum
  );
  import "DPI-C" function void dgen_mon_reset(input int cycle);
  import "DPI-C" function int dgen_mon_final(input int cycle);

  // CLOCK AND RESET
  // The reset starts high and falls a moment after time zero, so that a
  // random start state sees a falling edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #2 clk = ~clk;

  // DUT PORTS
  logic        [        15:0]              start_delay = 16'(StartMin);
  logic                                    setup_start = 1'b0;
  logic        [MaxNbeam-1:0][   LawW-1:0] setup_rx_law = '0;
  logic                                    setup_hdr_valid = 1'b0;
  logic        [   BeamW-1:0]              setup_hdr_beam = '0;
  law_header_t                             setup_hdr = '0;
  logic                                    setup_txap_valid = 1'b0;
  logic                                    setup_txap_tx = 1'b0;
  logic        [   BeamW-1:0]              setup_txap_beam = '0;
  logic        [     NCH-1:0][       31:0] setup_txap = '0;
  logic                                    fire = 1'b0;
  logic        [   WallW-1:0]              fire_wall = '0;
  logic                                    knot_rd_valid;
  logic        [    LawW-1:0]              knot_rd_law;
  logic        [KnotIdxW-1:0]              knot_rd_idx;
  logic        [     NCH-1:0][       63:0] knot_rd_data = {NCH{64'hDEAD_BEEF_A5A5_5A5A}};
  logic                                    slot_valid = 1'b0;
  slot_tag_t                               slot_tag = '0;
  logic                                    rd_valid;
  logic        [     NCH-1:0][  AddrW-1:0] rd_addr;
  logic        [     NCH-1:0][        3:0] rd_zero;
  logic                                    dg_valid;
  slot_tag_t                               dg_tag;
  logic        [     NCH-1:0][ PhaseW-1:0] dg_phase;
  logic        [     NCH-1:0][WeightW-1:0] dg_weight;
  logic                                    ev_clamp;

  npa_dgen #(
      .NCH      (NCH),
      .NBEAM    (NBEAM),
      .DLY_DEPTH(DLY_DEPTH),
      .NLAW     (NLAW)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_delay_i     (start_delay),
      .setup_start_i     (setup_start),
      .setup_rx_law_i    (setup_rx_law),
      .setup_hdr_valid_i (setup_hdr_valid),
      .setup_hdr_beam_i  (setup_hdr_beam),
      .setup_hdr_i       (setup_hdr),
      .setup_txap_valid_i(setup_txap_valid),
      .setup_txap_tx_i   (setup_txap_tx),
      .setup_txap_beam_i (setup_txap_beam),
      .setup_txap_i      (setup_txap),
      .fire_i            (fire),
      .fire_wall_i       (fire_wall),
      .knot_rd_valid_o   (knot_rd_valid),
      .knot_rd_law_o     (knot_rd_law),
      .knot_rd_idx_o     (knot_rd_idx),
      .knot_rd_data_i    (knot_rd_data),
      .slot_valid_i      (slot_valid),
      .slot_tag_i        (slot_tag),
      .rd_valid_o        (rd_valid),
      .rd_addr_o         (rd_addr),
      .rd_zero_o         (rd_zero),
      .dg_valid_o        (dg_valid),
      .dg_tag_o          (dg_tag),
      .dg_phase_o        (dg_phase),
      .dg_weight_o       (dg_weight),
      .ev_clamp_o        (ev_clamp)
  );

  // WEIGHT SUM
  // The fractional sum runs on the delay outputs with windows of zeros, which is enough to check
  // its weight sum against the reference weights.
  logic      [  ChanRdLat-1:0] win_valid_q;
  logic                        beam_valid;
  slot_tag_t                   beam_tag;
  logic      [BeamSampleW-1:0] beam_sample;
  logic      [      WsumW-1:0] beam_wsum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_valid_q <= '0;
    else win_valid_q <= {win_valid_q[ChanRdLat-2:0], rd_valid};
  end

  npa_sum #(
      .NCH(NCH)
  ) u_sum (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .norm_shift_i(3'd0),
      .dg_valid_i  (dg_valid),
      .dg_tag_i    (dg_tag),
      .dg_phase_i  (dg_phase),
      .dg_weight_i (dg_weight),
      .win_valid_i (win_valid_q[ChanRdLat-1]),
      .win_i       ('0),
      .beam_valid_o(beam_valid),
      .beam_tag_o  (beam_tag),
      .beam_o      (beam_sample),
      .beam_wsum_o (beam_wsum)
  );

  // LAW MEMORY
  // Knot data comes LawRdLat cycles after the request and holds until the
  // data of the next request replaces it.
  logic [LawRdLat-1:0]               knot_req_q = '0;
  logic [LawRdLat-1:0][    LawW-1:0] knot_law_q = '0;
  logic [LawRdLat-1:0][KnotIdxW-1:0] knot_idx_q = '0;

  always @(posedge clk) begin : law_memory
    logic [NCH-1:0][63:0] row;
    knot_req_q <= {knot_req_q[LawRdLat-2:0], knot_rd_valid === 1'b1};
    knot_law_q <= {knot_law_q[LawRdLat-2:0], knot_rd_law};
    knot_idx_q <= {knot_idx_q[LawRdLat-2:0], knot_rd_idx};
    if (knot_req_q[LawRdLat-2]) begin
      for (int lane = 0; lane < Nch; lane++) begin
        row[lane] = dgen_tb_knot(int'(knot_law_q[LawRdLat-2]), int'(knot_idx_q[LawRdLat-2]), lane);
      end
      knot_rd_data <= row;
    end
  end

  // MONITOR
  int edges = 0;
  int cycle = 0;  // cycle whose values the monitor sees
  int errors = 0;
  int printed = 0;
  int pending = 0;
  bit in_reset = 1'b0;

  function automatic void count_errors(int found, string what);
    if (found == 0) return;
    errors += found;
    if (printed < MaxPrinted) $error("dgen: %0d failure(s) at %s in cycle %0d", found, what, cycle);
    printed++;
  endfunction

  always @(posedge clk) begin : monitor
    bit [FlatAddrW-1:0] addr_flat;
    bit [FlatNibbleW-1:0] zero_flat;
    bit [FlatNibbleW-1:0] phase_flat;
    bit [FlatWeightW-1:0] weight_flat;
    int found;
    cycle = edges;
    edges <= edges + 1;
    if (rst_n !== 1'b1) begin
      if (!in_reset) begin
        dgen_mon_reset(cycle);
        pending = 0;
      end
      in_reset = 1'b1;
      if ({dg_valid, rd_valid, knot_rd_valid, ev_clamp, beam_valid} !== 5'b00000) begin
        count_errors(1, "an output that is not low in reset");
      end
    end else begin
      in_reset = 1'b0;
      if ($isunknown({dg_valid, rd_valid, knot_rd_valid, ev_clamp})) begin
        count_errors(1, "an unknown valid or event output");
      end

      // Inputs of this cycle first, so that a read in a slot's own cycle belongs to it
      if (setup_start) count_errors(dgen_mon_setup(cycle, longint'(setup_rx_law)), "setup");
      if (fire) count_errors(dgen_mon_fire(cycle, int'(fire_wall), int'(start_delay)), "fire");
      if (slot_valid) begin
        count_errors(dgen_mon_slot(cycle, int'(slot_tag)), "a slot");
        if (slot_tag.kind == SlotData) pending++;
      end

      if (knot_rd_valid === 1'b1) begin
        if ($isunknown({knot_rd_law, knot_rd_idx})) begin
          count_errors(1, "an unknown knot read address");
        end
        count_errors(dgen_mon_knot_read(cycle, int'(knot_rd_law), int'(knot_rd_idx)),
                     "a knot read");
      end

      if (dg_valid === 1'b1) begin
        if ($isunknown({dg_tag, dg_phase, dg_weight})) begin
          count_errors(1, "an unknown delay output");
        end
        if (rd_valid === 1'b1 && $isunknown({rd_addr, rd_zero})) begin
          count_errors(1, "an unknown tap address or mask");
        end
        addr_flat = '0;
        zero_flat = '0;
        phase_flat = '0;
        weight_flat = '0;
        addr_flat[Nch*AddrW-1:0] = rd_addr;
        zero_flat[Nch*4-1:0] = rd_zero;
        phase_flat[Nch*PhaseW-1:0] = dg_phase;
        weight_flat[Nch*WeightW-1:0] = dg_weight;
        found = dgen_mon_output(cycle, int'(rd_valid), int'(dg_tag), addr_flat, zero_flat,
                                phase_flat, weight_flat);
        count_errors(found, "an output");
        if (dg_tag.kind == SlotData && pending > 0) pending--;
      end else if (rd_valid === 1'b1) begin
        count_errors(1, "rd_valid_o without dg_valid_o");
      end

      if (ev_clamp === 1'b1) count_errors(dgen_mon_clamp_event(cycle), "ev_clamp_o");

      if (beam_valid === 1'b1) begin
        if ($isunknown({beam_tag, beam_wsum})) count_errors(1, "an unknown weight sum");
        if (beam_sample !== '0) count_errors(1, "a beam sample that is not zero from zero windows");
        count_errors(dgen_mon_wsum(cycle, int'(beam_tag), int'(beam_wsum)), "a weight sum");
      end else if (beam_valid !== 1'b0) begin
        count_errors(1, "an unknown beam_valid_o");
      end
    end
  end

  // DRIVER
  int drive_cycle = 0;
  int last_event = 0;
  bit after_reset = 1'b0;

  // Data inputs carry noise whenever their valid is low. Verilator dropped NBAs
  // to elements indexed by a loop variable in a task that waits, so wide inputs
  // are built in a local and assigned whole.
  task automatic next_cycle();
    logic [NCH-1:0][31:0] row;
    @(posedge clk);
    drive_cycle++;
    if (setup_start) setup_rx_law <= {$urandom, $urandom};
    if (setup_hdr_valid) begin
      setup_hdr <= decode_header({HeaderWords{$urandom}});
      setup_hdr_beam <= BeamW'($urandom);
    end
    if (setup_txap_valid) begin
      for (int lane = 0; lane < Nch; lane++) row[lane] = $urandom;
      setup_txap <= row;
      setup_txap_beam <= BeamW'($urandom);
      setup_txap_tx <= 1'($urandom);
    end
    if (fire) fire_wall <= WallW'($urandom);
    if (slot_valid) slot_tag <= $bits(slot_tag_t)'($urandom);
    setup_start <= 1'b0;
    setup_hdr_valid <= 1'b0;
    setup_txap_valid <= 1'b0;
    fire <= 1'b0;
    slot_valid <= 1'b0;
  endtask

  task automatic goto_cycle(int target);
    while (drive_cycle < target) next_cycle();
  endtask

  task automatic wait_drain();
    int waited = 0;
    while (pending != 0 && waited < DrainLimit) begin
      next_cycle();
      waited++;
    end
    if (pending != 0) begin
      count_errors(pending, "slots without output after the drain limit");
      pending = 0;
    end
    repeat (2 + $urandom_range(8)) next_cycle();
  endtask

  // The release is left to the next shot, which drives its setup in the first
  // cycle after the reset ends. Verilator lost a setup_start driven in the time
  // step in which the task of the previous shot had returned, so the release and
  // the setup come from one task call.
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    start_delay <= 16'(StartMin);
    repeat (cycles) next_cycle();
    after_reset = 1'b1;
  endtask

  task automatic release_reset();
    next_cycle();
    rst_n <= 1'b1;
    last_event = drive_cycle;
  endtask

  task automatic drive_marker(slot_kind_e kind);
    slot_tag_t tag;
    goto_cycle(last_event + 1 + $urandom_range(3));
    tag = '0;
    tag.kind = kind;
    tag.beam = BeamW'($urandom_range(Nbeam - 1));
    tag.n = NIdxW'($urandom);
    slot_valid <= 1'b1;
    slot_tag   <= tag;
    last_event = drive_cycle;
  endtask

  task automatic drive_header(int law, int beam);
    logic [HeaderW-1:0] raw;
    for (int word = 0; word < HeaderWords; word++)
      raw[32*word+:32] = dgen_tb_header_word(law, word);
    setup_hdr_valid <= 1'b1;
    setup_hdr_beam <= BeamW'(beam);
    setup_hdr <= decode_header(raw);
  endtask

  task automatic drive_row(int law, int beam);
    logic [NCH-1:0][31:0] row;
    for (int lane = 0; lane < Nch; lane++) row[lane] = dgen_tb_txap(law, lane);
    setup_txap <= row;
    setup_txap_valid <= 1'b1;
    setup_txap_tx <= beam < 0;
    setup_txap_beam <= beam < 0 ? BeamW'($urandom) : BeamW'(beam);
  endtask

  task automatic run_shot(int index);
    int info[32];
    int event_info[InfoGap];
    int events;
    int start;
    int length;
    int fire_rel;
    int setup_cycle;
    int fire_cycle;
    int slots_issued;
    int stop_at;
    int hdr_at[int];
    int row_at[int];
    bit stopped;
    slot_tag_t tag;
    logic [MaxNbeam-1:0][LawW-1:0] laws;

    dgen_tb_shot(index, info);
    dgen_tb_load_shot(index);
    start  = info[InfoStart];
    length = info[InfoLength];

    // Settings change only while the pipeline is idle.
    if (start != int'(start_delay)) begin
      if (after_reset || info[InfoGap] != 0) begin
        $error("dgen: testbench plan changes S without a drain in shot %0d", index);
        errors++;
      end
      wait_drain();
      start_delay <= 16'(start);
      last_event = drive_cycle;
    end else if (info[InfoGap] == 0 && !after_reset) begin
      wait_drain();
      last_event = drive_cycle;
    end

    // Setup
    if (after_reset) begin
      release_reset();
      setup_cycle = drive_cycle;
      after_reset = 1'b0;
    end else begin
      setup_cycle = last_event + (info[InfoGap] == 0 ? 1 : info[InfoGap]);
    end
    events = dgen_tb_event_count(index);
    for (int idx = 0; idx < events; idx++) begin
      dgen_tb_event(index, idx, event_info);
      if (event_info[InfoLength] == 0) hdr_at[event_info[InfoStart]] = event_info[InfoFireWall];
      else row_at[event_info[InfoStart]] = event_info[InfoFireWall];
    end
    fire_rel = TSetup + 1 + info[InfoFireOffset];
    stop_at  = info[InfoSetupAbort] >= 0 ? info[InfoSetupAbort] : fire_rel;
    for (int rel = 0; rel <= stop_at; rel++) begin
      goto_cycle(setup_cycle + rel);
      if (rel == 0) begin
        for (int beam = 0; beam < MaxNbeam; beam++) laws[beam] = LawW'(info[InfoLaw+beam]);
        setup_start  <= 1'b1;
        setup_rx_law <= laws;
      end
      if (hdr_at.exists(rel)) drive_header(info[InfoLaw+hdr_at[rel]], hdr_at[rel]);
      if (row_at.exists(rel))
        drive_row(row_at[rel] < 0 ? info[InfoTxLaw] : info[InfoLaw+row_at[rel]], row_at[rel]);
      if (rel == fire_rel) begin
        fire <= 1'b1;
        fire_wall <= WallW'(info[InfoFireWall]);
      end
    end
    last_event = drive_cycle;
    if (info[InfoSetupAbort] >= 0) begin
      if (info[InfoResetCycles] > 0) do_reset(info[InfoResetCycles]);
      return;
    end

    // Slots, beam b in cycle t_W + 1 + b of each strobe
    fire_cycle = setup_cycle + fire_rel;
    slots_issued = 0;
    stopped = 1'b0;
    for (int n = -Roll; n < length + Roll && !stopped; n++) begin
      for (int beam = 0; beam < Nbeam && !stopped; beam++) begin
        stopped = slots_issued == info[InfoSlots] || slots_issued == info[InfoResetAfter];
        if (!stopped) begin
          goto_cycle(fire_cycle + (start + n + int'(DMin)) * Cps + beam);
          tag = '0;
          tag.kind = SlotData;
          tag.beam = BeamW'(beam);
          tag.n = NIdxW'(n);
          tag.first = n == -Roll;
          tag.last = n == length + Roll - 1;
          tag.ovr = tag.last && info[InfoOvr] != 0;
          slot_valid <= 1'b1;
          slot_tag   <= tag;
          slots_issued++;
          last_event = drive_cycle;
        end
      end
    end
    if (info[InfoResetAfter] >= 0) begin
      goto_cycle(last_event + $urandom_range(2));
      do_reset(info[InfoResetCycles]);
      return;
    end
    if (info[InfoAbortMarker] != 0) drive_marker(SlotAbort);
    for (int idx = 0; idx < info[InfoSweepEnds]; idx++) drive_marker(SlotSweepEnd);
  endtask

  initial begin : driver
    int seed;
    int shots;
    string tests;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    if (dgen_tb_init(Nch, Nbeam, Cps, int'(DLY_DEPTH), int'(NLAW), seed, tests) == 0) begin
      $fatal(1, "dgen: the reference refused the build or the test list %s", tests);
    end
    shots = dgen_tb_shot_count();
    $display(
        "dgen: NCH %0d NBEAM %0d CPS %0d DLY_DEPTH %0d NLAW %0d, tests %s, seed %0d, %0d shots",
        NCH, NBEAM, CLK_PER_SAMPLE, DLY_DEPTH, NLAW, tests, seed, shots);

    #1 rst_n = 1'b0;
    repeat (4) next_cycle();
    rst_n <= 1'b1;
    repeat (3) next_cycle();
    last_event = drive_cycle;

    for (int index = 0; index < shots; index++) begin
      run_shot(index);
      if (index % 8 == 7) $display("dgen: %0d shots driven, cycle %0d", index + 1, drive_cycle);
    end
    if (after_reset) begin
      release_reset();
      after_reset = 1'b0;
    end
    wait_drain();
    repeat (16) next_cycle();

    cycle = edges;
    count_errors(dgen_mon_final(cycle), "the final check");
    if (errors != 0) $fatal(1, "dgen: FAILED with %0d failure(s)", errors);
    $display("dgen: PASSED");
    $finish;
  end

endmodule
