// Unit testbench of the aperture-gain stage, checked against the C++ model.
module tb_norm;

  import npa_pkg::*;
  import npa_model_dpi_pkg::*;

  localparam int WsumCount = 1 << WsumW;
  localparam int Passes = 8;  // one per NORM_SHIFT value
  localparam int MaxPrinted = 20;
  localparam int LatencyLimit = 64;
  localparam int ResetItems = 40;

  // DUT PORTS
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic      [            2:0] norm_shift;
  logic                        in_valid;
  slot_tag_t                   in_tag;
  logic      [BeamSampleW-1:0] in_sample;
  logic      [      WsumW-1:0] in_wsum;
  logic                        out_valid;
  slot_tag_t                   out_tag;
  logic      [BeamSampleW-1:0] out_sample;

  always #2 clk = ~clk;

  npa_post_norm dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .norm_shift_i(norm_shift),
      .in_valid_i  (in_valid),
      .in_tag_i    (in_tag),
      .in_sample_i (in_sample),
      .in_wsum_i   (in_wsum),
      .out_valid_o (out_valid),
      .out_tag_o   (out_tag),
      .out_sample_o(out_sample)
  );

  // SCOREBOARD
  typedef struct {
    logic [BeamSampleW-1:0] sample;
    logic [WsumW-1:0]               wsum;
    logic [2:0]                     shift;
    slot_tag_t                      tag;
    logic [BeamSampleW-1:0]         expected;
    longint                         cycle;
  } item_t;

  item_t  pending      [$];
  longint cycle = 0;
  longint sent = 0;
  longint received = 0;
  int     latency = -1;
  int     errors = 0;
  int     printed = 0;

  function automatic void fail(input string text);
    errors++;
    if (printed < MaxPrinted) begin
      printed++;
      $error("norm: %s", text);
    end
  endfunction

  function automatic logic [BeamSampleW-1:0] model_output(
      input logic [BeamSampleW-1:0] sample, input logic [WsumW-1:0] wsum, input logic [2:0] shift,
      input logic norm);
    int value;
    value = npa_model_post_norm(int'(signed'(sample)), int'(wsum), int'(shift), int'(norm));
    return value[BeamSampleW-1:0];
  endfunction

  // Inputs are taken and outputs compared on the same edge the stage sees.
  always @(posedge clk) begin : monitor
    item_t item;
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        fail($sformatf(
             "output in cycle %0d with nothing sent, sample %0d", cycle, signed'(out_sample)));
      end else begin
        item = pending.pop_front();
        received++;
        if (latency < 0) latency = int'(cycle - item.cycle);
        if (cycle - item.cycle != longint'(latency)) begin
          fail($sformatf(
               "latency %0d in cycle %0d, first item took %0d", cycle - item.cycle, cycle, latency
               ));
        end
        if (out_sample !== item.expected || out_tag !== item.tag) begin
          fail($sformatf(
               "b %0d, W %0d, NORM_SHIFT %0d, NORM %0b: expected sample %0d tag %h, seen sample %0d tag %h",
               signed'(item.sample),
               item.wsum,
               item.shift,
               item.tag.norm,
               signed'(item.expected),
               item.tag,
               signed'(out_sample),
               out_tag
               ));
        end
      end
    end
    if (rst_n && in_valid) begin
      item.sample = in_sample;
      item.wsum = in_wsum;
      item.shift = norm_shift;
      item.tag = in_tag;
      item.expected = model_output(in_sample, in_wsum, norm_shift, in_tag.norm);
      item.cycle = cycle;
      pending.push_back(item);
      sent++;
    end
  end

  // Reset is asynchronous, so the output valid falls before the next clock edge.
  // The check waits one time unit for the stage's own update to land.
  always @(negedge rst_n) begin
    #1;
    if (out_valid !== 1'b0) fail("out_valid_o high one time unit after reset is asserted");
  end

  // STIMULUS
  function automatic logic [BeamSampleW-1:0] pick_sample(input int kind);
    logic [BeamSampleW-1:0] value;
    int bits;
    value = BeamSampleW'($urandom);
    case (kind)
      0, 1:    value = BeamSampleW'($urandom);
      2, 3, 4: begin
        bits = $urandom_range(BeamSampleW, 1);
        value = BeamSampleW'($urandom) >> (BeamSampleW - bits);
        if (value[bits-1]) value = value | ~((BeamSampleW'(1) << bits) - 1);
      end
      5: begin
        case ($urandom_range(5, 0))
          0: value = {1'b1, {(BeamSampleW - 1) {1'b0}}};
          1: value = {1'b0, {(BeamSampleW - 1) {1'b1}}};
          2: value = '0;
          3: value = BeamSampleW'(1);
          4: value = '1;
          default: value = BeamSampleW'(64000);
        endcase
      end
      default: value = BeamSampleW'($urandom) >> $urandom_range(BeamSampleW - 1, 0);
    endcase
    return value;
  endfunction

  function automatic slot_tag_t pick_tag(input logic norm);
    slot_tag_t tag;
    tag = $bits(slot_tag_t)'($urandom);
    tag.norm = norm;
    return tag;
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_tag = pick_tag(1'b0);
      in_sample = BeamSampleW'($urandom);
      in_wsum = WsumW'($urandom);
    end
  endtask

  task automatic send(input logic [BeamSampleW-1:0] sample, input logic [WsumW-1:0] wsum,
                      input logic norm);
    @(negedge clk);
    in_valid = 1'b1;
    in_tag = pick_tag(norm);
    in_sample = sample;
    in_wsum = wsum;
  endtask

  task automatic drain();
    int waited;
    idle(1);
    waited = 0;
    while (pending.size() != 0 && waited < LatencyLimit) begin
      idle(1);
      waited++;
    end
    if (pending.size() != 0) fail($sformatf("%0d item(s) never left the stage", pending.size()));
    pending.delete();
    idle(4);
  endtask

  // Every W with NORM set in most passes and clear in one. NORM_SHIFT is a
  // register setting, so it changes only with the stage drained.
  task automatic sweep_every_sum(input int pass);
    norm_shift = 3'(pass);
    for (int wsum = 0; wsum < WsumCount; wsum++) begin
      send(pick_sample($urandom_range(7, 0)), WsumW'(wsum), ((wsum + pass) % Passes) != 0);
      if ($urandom_range(15, 0) == 0) idle($urandom_range(3, 1));
    end
    drain();
  endtask

  // Reset with items in flight drops them, and the first cycle after it takes an item.
  task automatic reset_in_traffic();
    for (int k = 0; k < ResetItems; k++) send(pick_sample(0), WsumW'($urandom), 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    sent -= longint'(pending.size());
    pending.delete();
    repeat (3) begin
      @(posedge clk);
      if (out_valid !== 1'b0) fail("out_valid_o high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    in_valid = 1'b1;
    in_tag = pick_tag(1'b1);
    in_sample = BeamSampleW'(-12345);
    in_wsum = WsumW'(777);
    drain();
  endtask

  // RECIPROCAL BOUND
  // |m r - 2^32| <= 2^18 is |W r(W) - 1| <= 2^-14 with W = m 2^(e-16).
  task automatic check_reciprocal();
    longint worst = 0;
    int bad = 0;
    for (int wsum = 1; wsum < WsumCount; wsum++) begin
      int     exponent;
      longint scaled;
      longint error;
      exponent = $clog2(wsum + 1) - 1;
      scaled = longint'(wsum) << (16 - exponent);
      error = scaled * longint'(npa_model_recip(wsum)) - (longint'(1) << 32);
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      if (error > (longint'(1) << 18)) begin
        bad++;
        if (bad <= MaxPrinted)
          $error("norm: reciprocal of W %0d is %0d", wsum, npa_model_recip(wsum));
      end
    end
    errors += bad;
    if (npa_model_recip(0) != 0) fail("reciprocal of W 0 is not 0");
    $display("norm: reciprocal bound held for every W, worst |m r - 2^32| = %0d (2^18 = %0d)",
             worst, longint'(1) << 18);
  endtask

  initial begin
    in_valid = 1'b0;
    in_tag = '0;
    in_sample = '0;
    in_wsum = '0;
    norm_shift = '0;
    check_reciprocal();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // first cycle after reset
    send(BeamSampleW'(1000), WsumW'(1024), 1'b1);
    drain();

    for (int pass = 0; pass < Passes; pass++) sweep_every_sum(pass);
    reset_in_traffic();

    if (latency < 0) fail("no item left the stage");
    if (sent != received) fail($sformatf("%0d items sent, %0d received", sent, received));
    if (errors != 0) $fatal(1, "norm: FAILED with %0d failure(s)", errors);
    $display("norm: PASSED, %0d items, latency %0d cycles", received, latency);
    $finish;
  end

endmodule
