// Unit testbench of one transmit element against the word and enable formulas of a shot.

module tb_txc_chan
  import npa_txc_pkg::*;
  import npa_interp_pkg::*;
#(
    parameter int unsigned DAC_W      = 12,
    parameter int unsigned WAVE_DEPTH = 1024
);

  localparam int unsigned WaveRows = WAVE_DEPTH / 4;
  localparam int unsigned WaveRowW = $clog2(WaveRows);
  localparam int unsigned RowBits = 4 * DAC_W;
  localparam longint FullScale = (64'sd1 <<< (DAC_W - 1)) - 1;
  localparam longint SampleMin = -(64'sd1 <<< (DAC_W - 1));
  localparam longint WordMax = FullScale;
  localparam longint WordMin = -FullScale;
  localparam int MaxCycles = 4_000_000;
  localparam int ReportLimit = 20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic                     next_we;
  txc_load_t                next_entry;
  logic                     fire;
  logic      [  TxcEnW-1:0] en_lead;
  logic      [  TxcEnW-1:0] en_tail;
  logic                     abort;
  logic                     busy;
  logic                     clip;
  logic      [   DAC_W-1:0] tx_data;
  logic                     tx_en;
  logic                     wave_req;
  logic                     wave_we;
  logic      [WaveRowW-1:0] wave_row;
  logic      [ RowBits-1:0] wave_wdata;
  logic      [ RowBits-1:0] wave_rdata;

  npa_txc_chan #(
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .next_we_i   (next_we),
      .next_i      (next_entry),
      .fire_i      (fire),
      .en_lead_i   (en_lead),
      .en_tail_i   (en_tail),
      .abort_i     (abort),
      .busy_o      (busy),
      .clip_o      (clip),
      .tx_data_o   (tx_data),
      .tx_en_o     (tx_en),
      .wave_req_i  (wave_req),
      .wave_we_i   (wave_we),
      .wave_row_i  (wave_row),
      .wave_wdata_i(wave_wdata),
      .wave_rdata_o(wave_rdata)
  );

  // REFERENCE
  typedef struct {
    int fire;       // cycle F
    int delay;      // 12.4 bits
    int weight;
    int start_row;
    int length;
    int lead;
    int tail;
    int abort;      // abort cycle, -1 for none
  } shot_t;

  longint wave_mem             [WAVE_DEPTH];
  shot_t  shots                [         $];
  int     cyc = 0;
  bit     checking = 1'b0;
  int     errors = 0;
  longint checks = 0;
  int     words_seen = 0;
  int     clips_seen = 0;
  int     early_words_seen = 0;

  function automatic longint sample_of(shot_t sh, int m);
    if (m < 0 || m >= sh.length) return 0;
    return wave_mem[sh.start_row*4+m];
  endfunction

  // sat(round(weight * sum_k h[f][k] s[n - 2 + k] / 2^24)), half up
  function automatic longint word_of(shot_t sh, int n, output bit saturated);
    longint acc;
    longint num;
    longint quot;
    longint unit;
    int     phase;
    phase = sh.delay % 16;
    acc   = 0;
    for (int k = 0; k < 4; k++) begin
      acc += longint'(InterpCoef[phase][k]) * sample_of(sh, n - 2 + k);
    end
    unit = 64'sd1 <<< 24;
    num  = acc * longint'(sh.weight) + unit / 2;
    quot = num / unit;
    if (num < 0 && quot * unit != num) quot -= 1;
    saturated = 1'b0;
    if (quot > WordMax) begin
      saturated = 1'b1;
      quot = WordMax;
    end else if (quot < WordMin) begin
      saturated = 1'b1;
      quot = WordMin;
    end
    return quot;
  endfunction

  function automatic int word0_cycle(shot_t sh);
    return sh.fire + TxcTTx + sh.lead + sh.delay / 16;
  endfunction

  function automatic int en_first(shot_t sh);
    return sh.fire + TxcTTx + sh.delay / 16 - 1;
  endfunction

  function automatic int en_last(shot_t sh);
    return word0_cycle(sh) + sh.length + 1 + sh.tail;
  endfunction

  // CHECKER
  // Runs at each rising edge on the values of the cycle that ends there.
  task automatic report(string what, longint expected, longint seen);
    errors++;
    if (errors <= ReportLimit) begin
      $error("cycle %0d: %s expected %0d seen %0d", cyc, what, expected, seen);
    end
  endtask

  task automatic check_cycle();
    shot_t  sh;
    longint exp_word;
    bit     exp_en;
    bit     exp_busy;
    bit     exp_clip;
    bit     loose;
    bit     saturated;
    int     n;
    exp_word = 0;
    exp_en   = 1'b0;
    exp_busy = 1'b0;
    exp_clip = 1'b0;
    loose    = 1'b0;
    if (shots.size() > 0 && shots[$].fire <= cyc) begin
      sh = shots[$];
      if (sh.weight != 0) begin
        n = cyc - word0_cycle(sh);
        if (n >= -1 && n <= sh.length + 1) begin
          exp_word = word_of(sh, n, saturated);
          exp_clip = saturated;
        end
        exp_en   = (cyc >= en_first(sh) && cyc <= en_last(sh));
        exp_busy = (cyc <= en_last(sh));
      end
      exp_busy |= (cyc == sh.fire);
      // The abort has two cycles to take effect.
      if (sh.abort >= 0 && cyc > sh.abort) begin
        loose = (cyc == sh.abort + 1);
        if (!loose) begin
          exp_word = 0;
          exp_en   = 1'b0;
          exp_clip = 1'b0;
          exp_busy = 1'b0;
        end
      end
    end
    checks++;
    if (loose) begin
      if (tx_data != '0 && longint'($signed(tx_data)) != exp_word) begin
        report("word after abort", exp_word, longint'($signed(tx_data)));
      end
      if (tx_en && !exp_en) report("enable after abort", exp_en, tx_en);
      if (clip && !exp_clip) report("clip after abort", exp_clip, clip);
      return;
    end
    if (longint'($signed(tx_data)) != exp_word) begin
      report("word", exp_word, longint'($signed(tx_data)));
    end
    if (tx_en !== exp_en) report("enable", exp_en, tx_en);
    if (clip !== exp_clip) report("clip", exp_clip, clip);
    if (busy !== exp_busy) report("busy", exp_busy, busy);
    if (exp_word != 0) words_seen++;
    if (exp_clip) clips_seen++;
    if (shots.size() > 0 && exp_word != 0 && cyc == word0_cycle(shots[$]) - 1) begin
      early_words_seen++;
    end
  endtask

  always @(posedge clk) begin
    if (checking) begin
      check_cycle();
    end
    cyc++;
  end

  // STIMULUS
  task automatic idle_inputs();
    next_we    = 1'b0;
    next_entry = '0;
    fire       = 1'b0;
    en_lead    = '0;
    en_tail    = '0;
    abort      = 1'b0;
    wave_req   = 1'b0;
    wave_we    = 1'b0;
    wave_row   = '0;
    wave_wdata = '0;
  endtask

  task automatic step();
    @(negedge clk);
    next_we  = 1'b0;
    fire     = 1'b0;
    abort    = 1'b0;
    wave_req = 1'b0;
    wave_we  = 1'b0;
  endtask

  task automatic wait_idle();
    while (busy) step();
  endtask

  task automatic write_row(int row);
    logic [RowBits-1:0] data;
    for (int slot = 0; slot < 4; slot++) begin
      data[slot*DAC_W+:DAC_W] = DAC_W'(wave_mem[row*4+slot]);
    end
    wave_req   = 1'b1;
    wave_we    = 1'b1;
    wave_row   = WaveRowW'(row);
    wave_wdata = data;
    step();
  endtask

  task automatic write_rows(int first, int count);
    for (int row = first; row < first + count; row++) write_row(row);
  endtask

  // Read latency of the waveform port is two cycles.
  task automatic read_check(int row);
    logic [RowBits-1:0] expected;
    for (int slot = 0; slot < 4; slot++) begin
      expected[slot*DAC_W+:DAC_W] = DAC_W'(wave_mem[row*4+slot]);
    end
    wave_req = 1'b1;
    wave_we  = 1'b0;
    wave_row = WaveRowW'(row);
    step();
    step();
    if (wave_rdata !== expected) begin
      errors++;
      $error("waveform row %0d read back %h, written %h", row, wave_rdata, expected);
    end
  endtask

  function automatic longint random_sample();
    case ($urandom_range(
        0, 5
    ))
      0: return FullScale;
      1: return SampleMin;
      default: return longint'($urandom_range(0, 2 * FullScale + 1)) + SampleMin;
    endcase
  endfunction

  task automatic load(shot_t sh);
    next_we                   = 1'b1;
    next_entry.delay          = TxcDelayW'(sh.delay);
    next_entry.weight         = TxcWeightW'(sh.weight);
    next_entry.desc.start_row = TxcRowW'(sh.start_row);
    next_entry.desc.length    = TxcLenW'(sh.length);
  endtask

  // Fires in the current cycle. The caller steps the clock.
  task automatic fire_now(shot_t sh);
    sh.fire  = cyc;
    sh.abort = -1;
    fire     = 1'b1;
    en_lead  = TxcEnW'(sh.lead);
    en_tail  = TxcEnW'(sh.tail);
    shots.push_back(sh);
  endtask

  task automatic abort_now();
    abort = 1'b1;
    if (shots.size() > 0 && shots[$].abort < 0) shots[$].abort = cyc;
  endtask

  // One shot from idle: load, a few cycles, fire, play to the end or abort at a cycle after F.
  task automatic shot(shot_t sh, int abort_after = -1);
    wait_idle();
    load(sh);
    step();
    step();
    fire_now(sh);
    step();
    if (abort_after >= 0) begin
      repeat (abort_after - 1) step();
      abort_now();
      step();
    end
    wait_idle();
    repeat (2) step();
  endtask

  function automatic shot_t make_shot(int delay, int weight, int start_row, int length, int lead,
                                      int tail);
    shot_t sh;
    sh.fire      = -1;
    sh.delay     = delay;
    sh.weight    = weight;
    sh.start_row = start_row;
    sh.length    = length;
    sh.lead      = lead;
    sh.tail      = tail;
    sh.abort     = -1;
    return sh;
  endfunction

  function automatic shot_t random_shot();
    int length;
    int start_row;
    int delay_int;
    int weight;
    case ($urandom_range(
        0, 7
    ))
      0: length = 1;
      1: length = $urandom_range(1, 8);
      2: length = $urandom_range(1, WAVE_DEPTH);
      default: length = $urandom_range(1, 80);
    endcase
    start_row = $urandom_range(0, (WAVE_DEPTH - length) / 4);
    delay_int = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 4095) : $urandom_range(0, 120);
    case ($urandom_range(
        0, 9
    ))
      0: weight = 0;
      1: weight = 1023;
      2: weight = -1023;
      default: weight = $urandom_range(0, 2046) - 1023;
    endcase
    return make_shot(
        delay_int * 16 + $urandom_range(
            0, 15
        ),
        weight,
        start_row,
        length,
        ($urandom_range(
            0, 3
        ) == 0) ? 63 : $urandom_range(
            0, 63
        ),
        ($urandom_range(
            0, 3
        ) == 0) ? 0 : $urandom_range(
            0, 63)
    );
  endfunction

  // TESTS
  task automatic test_readback();
    for (int i = 0; i < 16; i++) read_check($urandom_range(0, WaveRows - 1));
  endtask

  task automatic test_directed();
    // Zero delay at phase 15/16 with a full-scale first sample, so word -1 is not zero.
    wave_mem[0] = FullScale;
    wave_mem[1] = SampleMin;
    write_rows(0, 1);
    for (int lead = 0; lead <= 63; lead += 63) begin
      for (int tail = 0; tail <= 63; tail += 63) begin
        shot(make_shot(15, 1023, 0, 24, lead, tail));
        shot(make_shot(15, -1023, 0, 24, lead, tail));
      end
    end

    // A one-sample waveform at every phase.
    for (int phase = 0; phase < 16; phase++) begin
      shot(make_shot(3 * 16 + phase, 1023, 0, 1, phase % 2 == 0 ? 0 : 63, 5));
    end

    // Weights 0, -1023 and 1023.
    shot(make_shot(40, 0, 1, 30, 10, 10));
    shot(make_shot(41, -1023, 1, 30, 0, 0));
    shot(make_shot(42, 1023, 1, 30, 63, 63));
  endtask

  // Alternating full-scale pairs overshoot at half phase, so the words saturate.
  task automatic test_overshoot();
    for (int m = 0; m < 64; m++) begin
      wave_mem[64+m] = (m % 4 < 2) ? FullScale : SampleMin;
    end
    write_rows(16, 16);
    for (int phase = 6; phase <= 10; phase++) begin
      shot(make_shot(2 * 16 + phase, 1023, 16, 64, 0, 0));
      shot(make_shot(2 * 16 + phase, -1023, 16, 64, 3, 1));
    end
  endtask

  // The largest delay with a waveform of WAVE_DEPTH samples and EN_LEAD and EN_TAIL at 63.
  task automatic test_longest();
    shot(make_shot(16'hffff, -1023, 0, WAVE_DEPTH, 63, 63));
    shot(make_shot(16'hfff0, 1023, 0, WAVE_DEPTH, 0, 0));
  endtask

  // Aborts in the lead, in play and in the tail.
  task automatic test_abort();
    shot_t sh;
    sh = make_shot(20 * 16 + 7, 1023, 2, 40, 63, 63);
    shot(sh, 30);
    shot(sh, TxcTTx + 63 + 20 - 1);
    shot(sh, TxcTTx + 63 + 20 + 10);
    shot(sh, TxcTTx + 63 + 20 + 40 + 2 + 20);
    shot(sh, 1);
    sh = make_shot(0, -1023, 0, 1, 0, 0);
    shot(sh, TxcTTx);
  endtask

  // Resets in the lead, in play and in the tail. The reset falls in the middle of a cycle, so
  // that cycle may still show the shot, and from the next one every output is zero.
  task automatic reset_in_shot(shot_t sh, int after);
    wait_idle();
    load(sh);
    step();
    fire_now(sh);
    step();
    repeat (after - 1) step();
    shots[$].abort = cyc - 1;
    rst_ni = 1'b0;
    repeat (3) step();
    rst_ni = 1'b1;
    step();
    wait_idle();
    repeat (2) step();
  endtask

  task automatic test_reset();
    shot_t sh;
    sh = make_shot(9 * 16 + 12, -700, 5, 33, 40, 50);
    reset_in_shot(sh, 20);
    reset_in_shot(sh, TxcTTx + 40 + 9 + 10);
    reset_in_shot(sh, TxcTTx + 40 + 9 + 33 + 2 + 25);
    // the waveform memory keeps its rows through a reset
    shot(sh);
  endtask

  // Back-to-back shots, the next entry loaded during play and fired as soon as busy falls.
  task automatic test_back_to_back(int count);
    shot_t current;
    shot_t upcoming;
    int    load_at;
    wait_idle();
    current = random_shot();
    load(current);
    step();
    fire_now(current);
    for (int i = 0; i < count; i++) begin
      upcoming = random_shot();
      load_at  = $urandom_range(0, 2);
      if (load_at == 0) begin
        // the load meets the fire, which takes the entry loaded before
        load(upcoming);
        step();
      end else begin
        step();
        repeat ($urandom_range(
            0, TxcTTx + current.lead + current.delay / 16
        )) begin
          if (!busy) break;
          step();
        end
        load(upcoming);
        step();
      end
      wait_idle();
      fire_now(upcoming);
      current = upcoming;
    end
    step();
    wait_idle();
    repeat (2) step();
  endtask

  task automatic test_random(int count);
    for (int i = 0; i < count; i++) begin
      shot_t sh;
      sh = random_shot();
      if ($urandom_range(0, 7) == 0) begin
        shot(sh, $urandom_range(1, TxcTTx + sh.lead + sh.delay / 16 + sh.length + sh.tail + 4));
      end else begin
        shot(sh);
      end
    end
  endtask

  // MAIN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    #2 rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    step();
    checking = 1'b1;

    for (int m = 0; m < WAVE_DEPTH; m++) wave_mem[m] = random_sample();
    write_rows(0, WaveRows);
    test_readback();
    $display("txc chan: waveform memory written and read back");

    test_directed();
    $display("txc chan: directed shots done at cycle %0d", cyc);
    test_overshoot();
    $display("txc chan: overshoot shots done at cycle %0d", cyc);
    test_abort();
    $display("txc chan: abort shots done at cycle %0d", cyc);
    test_reset();
    $display("txc chan: reset shots done at cycle %0d", cyc);
    test_longest();
    $display("txc chan: longest shots done at cycle %0d", cyc);

    for (int m = 0; m < WAVE_DEPTH; m++) wave_mem[m] = random_sample();
    write_rows(0, WaveRows);
    test_back_to_back(60);
    $display("txc chan: back-to-back shots done at cycle %0d", cyc);
    test_random(150);
    $display("txc chan: random shots done at cycle %0d", cyc);

    checking = 1'b0;
    $display(
        "txc chan: %0d shots, %0d cycles checked, %0d non-zero words, %0d clipped, %0d non-zero words -1",
        shots.size(), checks, words_seen, clips_seen, early_words_seen);
    if (words_seen == 0 || clips_seen == 0 || early_words_seen == 0) begin
      $error("txc chan: a directed case never occurred");
      errors++;
    end
    if (errors == 0) begin
      $display("txc chan: PASSED");
    end else begin
      $display("txc chan: FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait (cyc == MaxCycles);
    $fatal(1, "txc chan: no end after %0d cycles", MaxCycles);
  end

endmodule
