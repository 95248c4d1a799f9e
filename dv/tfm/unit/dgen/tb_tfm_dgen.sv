// Unit testbench of the TFM delay generator, checked against integer and double-precision references.
module tb_tfm_dgen
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH         = 16,
    parameter int unsigned ASCAN_DEPTH = 512
);

  localparam int unsigned IndexW = $clog2(ASCAN_DEPTH);
  localparam int Nch = int'(NCH);
  localparam int Depth = int'(ASCAN_DEPTH);
  localparam int MaxPrinted = 20;
  localparam int QueueDepth = 64;
  localparam int DrainCycles = 80;

  // SCHEDULE OF THE SPECIFICATION
  localparam int SetupCycles = $clog2(NCH) + 30;  // cap_start_i to the load of row 0
  localparam int RdLat = 36;  // emission of a pixel to its read request
  localparam int SumLat = int'(CapRdLat);  // read request to the sum outputs

  // REFERENCE
  import "DPI-C" function void tfm_dgen_ref_grid(
    input int nch,
    input int depth,
    input int nx,
    input int nz,
    input int m,
    input int x_off,
    input int z0,
    input int dx,
    input int dz,
    input int aperture,
    input int t0,
    input int start,
    input int length
  );
  import "DPI-C" function int tfm_dgen_ref_check(
    input int element,
    input int column,
    input int row,
    input int lane,
    input int index_seen,
    input int zero_seen,
    input int phase_seen,
    input int active_seen
  );
  import "DPI-C" function void tfm_dgen_ref_report();
  import "DPI-C" function int tfm_dgen_ref_failures();
  import "DPI-C" function int tfm_dgen_ref_cover_missing();

  // DEVICE UNDER TEST
  logic                          clk;
  logic                          rst_n;
  cfg_t                          cfg;
  logic                          cap_start;
  logic                          proc_start;
  logic                          proc_abort;
  shot_t                         shot;
  logic                          issue_ok;
  logic                          issue_beat;
  logic                          rd_valid;
  logic [NCH-1:0][   IndexW-1:0] rd_index;
  logic [NCH-1:0][          1:0] rd_zero;
  logic                          sum_valid;
  logic [NCH-1:0][   PhaseW-1:0] phase;
  logic [NCH-1:0]                active;
  pixel_tag_t                    tag;

  npa_tfm_dgen #(
      .NCH        (NCH),
      .ASCAN_DEPTH(ASCAN_DEPTH)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .cap_start_i (cap_start),
      .proc_start_i(proc_start),
      .proc_abort_i(proc_abort),
      .shot_i      (shot),
      .issue_ok_i  (issue_ok),
      .issue_beat_o(issue_beat),
      .rd_valid_o  (rd_valid),
      .rd_index_o  (rd_index),
      .rd_zero_o   (rd_zero),
      .sum_valid_o (sum_valid),
      .phase_o     (phase),
      .active_o    (active),
      .tag_o       (tag)
  );

  // CLOCK AND CYCLE COUNT
  int cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ERRORS
  int errors;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MaxPrinted) begin
      $display("FAIL dgen at cycle %0d: %s", cycle, text);
    end
  endfunction

  // SHOT STATE SEEN BY THE MONITOR
  int grid_nx;
  int grid_nz;
  int grid_m;
  int shot_pixels;
  bit shot_open;
  bit quiet;  // no output may be valid
  bit check_timing;
  int check_permille;  // share of pixels whose lanes are checked
  int first_cycle;  // read request of pixel (0, 0)
  int row_period;
  int next_column;
  int next_row;
  int issued;
  int summed;
  int beats;
  bit issue_ok_last;

  // Read requests waiting for their sum outputs
  int                          pending_cycle [QueueDepth];
  int                          pending_column[QueueDepth];
  int                          pending_row   [QueueDepth];
  logic [NCH-1:0][IndexW-1:0]  pending_index [QueueDepth];
  logic [NCH-1:0][       1:0]  pending_zero  [QueueDepth];
  int                          pending_head;
  int                          pending_count;

  // MONITOR
  always @(negedge clk) begin
    // The random start state meets the first reset edge in time 0, so the check starts later.
    if (cycle > 0 && !rst_n && (rd_valid || sum_valid || issue_beat)) begin
      fail("output valid during reset");
    end
    if (rst_n) begin
      if (quiet && (rd_valid || sum_valid || issue_beat)) begin
        fail("output valid after proc_abort_i");
      end

      // Issue announcements
      if (issue_beat) begin
        if (!shot.last) begin
          fail("issue_beat_o outside the last transmit");
        end
        if (!issue_ok_last) begin
          fail("issue_beat_o for a group decided while issue_ok_i was low");
        end
        beats++;
      end

      // Read requests in scan order
      if (rd_valid && !quiet) begin
        if (!shot_open || issued >= shot_pixels) begin
          fail("read request beyond the pixels of the shot");
        end else begin
          if (shot.last && issued >= 4 * beats) begin
            fail($sformatf("pixel %0d issued beyond the %0d groups announced", issued, beats));
          end
          if (check_timing && cycle != first_cycle + next_row * row_period + next_column) begin
            fail($sformatf("pixel (%0d, %0d): read request in cycle %0d, expected %0d",
                           next_column, next_row, cycle,
                           first_cycle + next_row * row_period + next_column));
          end
          if (pending_count == QueueDepth) begin
            fail("more than the queue of read requests outstanding");
          end else begin
            int slot;
            slot = (pending_head + pending_count) % QueueDepth;
            pending_cycle[slot]  = cycle;
            pending_column[slot] = next_column;
            pending_row[slot]    = next_row;
            pending_index[slot]  = rd_index;
            pending_zero[slot]   = rd_zero;
            pending_count++;
          end
          issued++;
          next_column++;
          if (next_column == grid_nx) begin
            next_column = 0;
            next_row++;
          end
        end
      end

      // Sum outputs
      if (sum_valid && !quiet) begin
        if (pending_count == 0) begin
          fail("sum_valid_o without a read request");
        end else begin
          check_pixel(pending_head);
          pending_head = (pending_head + 1) % QueueDepth;
          pending_count--;
          summed++;
        end
      end

      issue_ok_last = issue_ok;
    end
  end

  task automatic check_pixel(input int slot);
    int column;
    int row;
    pixel_tag_t expected;
    column = pending_column[slot];
    row = pending_row[slot];
    if (cycle - pending_cycle[slot] != SumLat) begin
      fail($sformatf("pixel (%0d, %0d): sum outputs %0d cycles after the read request, expected %0d",
                     column, row, cycle - pending_cycle[slot], SumLat));
    end
    expected.first      = shot.first;
    expected.last       = shot.last;
    expected.row_start  = column == 0;
    expected.grid_start = column == 0 && row == 0;
    expected.grid_end   = column == grid_nx - 1 && row == grid_nz - 1;
    if (tag !== expected) begin
      fail($sformatf("pixel (%0d, %0d): tag %b, expected %b", column, row, tag, expected));
    end
    if (check_permille >= 1000 || $urandom_range(999) < check_permille) begin
      for (int lane = 0; lane < Nch; lane++) begin
        int mask;
        mask = tfm_dgen_ref_check(int'(shot.element), column, row, lane,
                                  int'(pending_index[slot][lane]), int'(pending_zero[slot][lane]),
                                  int'(phase[lane]), int'(active[lane]));
        if (mask != 0) begin
          errors++;
        end
      end
    end
  endtask

  // ISSUE CREDIT
  // Mode 0 keeps issue_ok_i high, mode 1 drops it at random, mode 2 holds long pauses.
  int stall_mode;
  int pause_left;

  always @(posedge clk) begin
    #1;
    case (stall_mode)
      1: issue_ok = $urandom_range(99) < 55;
      2: begin
        if (pause_left > 0) begin
          issue_ok   = 1'b0;
          pause_left = pause_left - 1;
        end else if ($urandom_range(999) < 8) begin
          issue_ok   = 1'b0;
          pause_left = int'($urandom_range(400, 40));
        end else begin
          issue_ok = 1'b1;
        end
      end
      default: issue_ok = 1'b1;
    endcase
  end

  // STIMULUS
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic set_grid(input int nx, input int nz, input int m, input int x_off, input int z0,
                          input int dx, input int dz, input int aperture, input int t0,
                          input int start, input int length);
    cfg = '0;
    cfg.tx_count = CountW'(Nch);
    cfg.tx_stride = 8'd1;
    cfg.nx = NxW'(nx);
    cfg.nz = NzW'(nz);
    cfg.pitch_m = 3'(m);
    cfg.x_off = XOffW'(x_off);
    cfg.z0 = Z0W'(z0);
    cfg.dx = StepW'(dx);
    cfg.dz = StepW'(dz);
    cfg.aperture = ApertureW'(aperture);
    cfg.t0 = T0W'(t0);
    cfg.start = StartW'(start);
    cfg.length = LengthW'(length);
    cfg.fire_width = 8'd8;
    grid_nx = nx;
    grid_nz = nz;
    grid_m = m;
    row_period = nx > m * (Nch - 1) + 1 ? nx : m * (Nch - 1) + 1;
    tfm_dgen_ref_grid(Nch, Depth, nx, nz, m, x_off, z0, dx, dz, aperture, t0, start, length);
  endtask

  task automatic random_grid(input int nx, input int nz, input int m);
    int dx;
    int dz;
    int x_off;
    int z0;
    int length;
    dx = int'($urandom_range(8192, 128));
    dz = int'($urandom_range(8192, 128));
    x_off = int'($urandom_range(2 * nx * dx + 2 * m * Nch * dx)) - nx * dx - m * Nch * dx;
    z0 = int'($urandom_range(300 * 1024));
    length = 4 * int'($urandom_range(Depth / 4, 16));
    set_grid(nx, nz, m, x_off, z0, dx, dz, int'($urandom_range(4095)),
             int'($urandom_range(160 * 1024)) - 80 * 1024, int'($urandom_range(120)), length);
  endtask

  // abort_at: pixels issued before proc_abort_i, -1 for none, -2 to abort before proc_start_i,
  // below -2 for a reset after -abort_at pixels
  task automatic run_shot(input int element, input bit first, input bit last, input int proc_delay,
                          input int stall, input int abort_at, input int permille);
    int t_cap;
    int t_proc;
    int prefill_end;
    int wait_cycles;
    shot.element   = ElemW'(element);
    shot.first     = first;
    shot.last      = last;
    stall_mode     = last ? stall : 0;
    pause_left     = 0;
    check_permille = permille;
    check_timing   = stall_mode == 0;
    shot_pixels    = grid_nx * grid_nz;
    next_column    = 0;
    next_row       = 0;
    issued         = 0;
    summed         = 0;
    beats          = 0;
    pending_count  = 0;
    first_cycle    = -1;
    shot_open      = 1'b1;

    cap_start = 1'b1;
    t_cap = cycle;
    step();
    cap_start = 1'b0;
    repeat (proc_delay - 1) step();
    if (abort_at == -2) begin
      abort_now();
      return;
    end
    proc_start = 1'b1;
    t_proc = cycle;
    prefill_end = t_cap + SetupCycles + grid_m * (Nch - 1) + 1;
    first_cycle = (t_proc > prefill_end ? t_proc : prefill_end) + RdLat;
    step();
    proc_start = 1'b0;

    wait_cycles = 0;
    while (summed < shot_pixels && wait_cycles < 400000) begin
      if (abort_at >= 0 && issued >= abort_at) begin
        abort_now();
        return;
      end
      if (abort_at < -2 && issued >= -abort_at) begin
        reset_now();
        return;
      end
      step();
      wait_cycles++;
    end
    if (summed < shot_pixels) begin
      fail($sformatf("time-out with %0d of %0d pixels", summed, shot_pixels));
    end
    repeat (DrainCycles) step();
    if (last && beats != shot_pixels / 4) begin
      fail($sformatf("%0d groups announced, expected %0d", beats, shot_pixels / 4));
    end
    shot_open = 1'b0;
  endtask

  task automatic abort_now();
    proc_abort = 1'b1;
    step();
    proc_abort    = 1'b0;
    quiet         = 1'b1;
    shot_open     = 1'b0;
    pending_count = 0;
    repeat (DrainCycles) step();
    quiet = 1'b0;
  endtask

  // The reset is released in the cycle after the next rising edge, as the synchronizer of
  // the top releases it.
  task automatic reset_now();
    #2;
    rst_n = 1'b0;
    quiet = 1'b1;
    shot_open = 1'b0;
    pending_count = 0;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (DrainCycles) step();
    quiet = 1'b0;
  endtask

  task automatic all_transmits(input int stall);
    for (int element = 0; element < Nch; element++) begin
      run_shot(element, element == 0, element == Nch - 1, int'($urandom_range(220, 1)), stall, -1,
               1000);
    end
  endtask

  // Row 0 at depth 0 with DX = 1024 gives delays of whole samples, so T0 sets the phase of
  // every pair. The three offsets place reads at k = -1, at p = L - 1.5 and at k = L - 1
  // with phase 15.
  task automatic exact_grids(input int nx, input bit every_transmit);
    int offsets[3] = '{-1536, 2560, 1984};
    foreach (offsets[index]) begin
      set_grid(nx, 1, 1, 0, 0, 1024, 1024, 4095, offsets[index], 0, 64);
      if (every_transmit) begin
        all_transmits(0);
      end else begin
        run_shot(0, 1'b1, 1'b0, 1, 0, -1, 1000);
        run_shot(int'($urandom_range(Nch - 1)), 1'b0, 1'b1, 60, 1, -1, 1000);
      end
    end
  endtask

  // SUITES
  task automatic small_suite();
    int widths[5] = '{16, 20, 24, 28, 32};
    int depths[4] = '{1, 2, 3, 5};
    int pitches[3] = '{1, 2, 4};
    int count;
    count = 0;
    foreach (pitches[m]) begin
      foreach (widths[w]) begin
        random_grid(widths[w], depths[count % 4], pitches[m]);
        all_transmits(1 + count % 2);
        count++;
      end
    end

    // Register extremes
    set_grid(16, 3, 4, -(1 << 23), (1 << 23) - 1, 65535, 65535, 4095, (1 << 23) - 1, 0, Depth);
    all_transmits(2);
    set_grid(32, 2, 1, (1 << 23) - 1, 0, 65535, 65535, 0, -(1 << 23), 65535, 64);
    all_transmits(1);
    set_grid(20, 4, 2, -3000, 1, 1, 1, 2048, 0, 0, 64);
    all_transmits(0);

    // Most negative T0 with the largest S. Row 451 lies at Z = 37,753,344, so the pair under
    // the transmit element reads k = 10, which the offset C = T0 - 1024 S + 32 only reaches
    // when it is held in 28 signed bits.
    set_grid(16, 452, 1, 0, 8197059, 1024, 65535, 4095, -(1 << 23), 65535, 64);
    run_shot(5, 1'b1, 1'b0, 1, 0, -1, 1000);
    run_shot(Nch - 1, 1'b0, 1'b1, 1, 1, -1, 1000);

    exact_grids(32, 1'b1);
    set_grid(32, 2, 4, -4096, 0, 1024, 2048, 1024, -1088, 0, 64);
    all_transmits(1);

    // Aborts before and during the scan, each followed by a whole shot
    random_grid(24, 3, 2);
    run_shot(3, 1'b1, 1'b0, 40, 0, -2, 1000);
    run_shot(3, 1'b1, 1'b0, 5, 0, -1, 1000);
    run_shot(5, 1'b0, 1'b1, 30, 1, 37, 1000);
    run_shot(5, 1'b0, 1'b1, 30, 1, -1, 1000);
    run_shot(0, 1'b1, 1'b0, 1, 0, 1, 1000);
    run_shot(Nch - 1, 1'b0, 1'b1, 1, 2, -1, 1000);

    // Resets in mid-scan, each followed by a whole shot
    run_shot(2, 1'b1, 1'b0, 20, 0, -30, 1000);
    run_shot(2, 1'b1, 1'b0, 20, 0, -1, 1000);
    run_shot(7, 1'b0, 1'b1, 20, 2, -50, 1000);
    run_shot(7, 1'b0, 1'b1, 20, 2, -1, 1000);
  endtask

  task automatic default_suite();
    int widths[4] = '{256, 256, 64, 128};
    for (int index = 0; index < 4; index++) begin
      int m;
      m = 1 << $urandom_range(2);
      random_grid(widths[index], int'($urandom_range(4, 2)), m);
      for (int count = 0; count < 3; count++) begin
        run_shot(int'($urandom_range(Nch - 1)), count == 0, count == 2,
                 int'($urandom_range(700, 1)), 1 + index % 2, -1, 1000);
      end
    end

    exact_grids(64, 1'b0);

    // The full default grid, lanes checked on a sample of the pixels
    random_grid(256, 256, 2);
    run_shot(int'($urandom_range(Nch - 1)), 1'b1, 1'b1, 300, 0, -1, 8);
    run_shot(int'($urandom_range(Nch - 1)), 1'b1, 1'b1, 300, 2, 9000, 8);
    random_grid(256, 2, 2);
    run_shot(int'($urandom_range(Nch - 1)), 1'b1, 1'b1, 100, 2, -1, 1000);
  endtask

  // MAIN
  initial begin
    int seed;
    string suite;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("suite=%s", suite)) begin
      suite = "small";
    end
    void'($urandom(seed));
    errors     = 0;
    cycle      = 0;
    quiet      = 1'b0;
    shot_open  = 1'b0;
    stall_mode = 0;
    cap_start  = 1'b0;
    proc_start = 1'b0;
    proc_abort = 1'b0;
    shot       = '0;
    cfg        = '0;
    pending_head = 0;
    pending_count = 0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (4) step();

    if (suite == "small") begin
      small_suite();
    end else if (suite == "default") begin
      default_suite();
    end else begin
      fail($sformatf("unknown suite %s", suite));
    end

    tfm_dgen_ref_report();
    errors += tfm_dgen_ref_cover_missing();
    if (errors == 0 && tfm_dgen_ref_failures() == 0) begin
      $display("tfm dgen: PASSED (suite %s, NCH %0d, %0d cycles)", suite, Nch, cycle);
    end else begin
      $error("tfm dgen: FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
