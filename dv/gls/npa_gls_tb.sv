// Gate-level smoke test of the default build: reset from X, registers and one shot.
`timescale 1ns / 1ps

module npa_gls_tb;

  localparam int unsigned NCH = 64;
  localparam int unsigned NBEAM = 4;
  localparam int unsigned CLK_PER_SAMPLE = 4;
  localparam int unsigned ADC_W = 12;
  localparam int unsigned DLY_DEPTH = 1024;
  localparam int unsigned NLAW = 256;

  localparam int unsigned AddrW = 23;
  localparam int unsigned RecordLength = 64;
  localparam int unsigned DataBeats = RecordLength / 4;
  localparam int unsigned GateBeats = 8;
  localparam int unsigned CycleLimit = 200_000;

  // REGISTER MAP
  localparam logic [AddrW-1:0] RegId = 23'h000;
  localparam logic [AddrW-1:0] RegParam0 = 23'h004;
  localparam logic [AddrW-1:0] RegParam1 = 23'h008;
  localparam logic [AddrW-1:0] RegCtrl = 23'h010;
  localparam logic [AddrW-1:0] RegCmd = 23'h014;
  localparam logic [AddrW-1:0] RegStatus = 23'h018;
  localparam logic [AddrW-1:0] RegIrqStatus = 23'h020;
  localparam logic [AddrW-1:0] RegIrqEnable = 23'h024;
  localparam logic [AddrW-1:0] RegCntShots = 23'h050;
  localparam logic [AddrW-1:0] RegPrfPeriod = 23'h060;
  localparam logic [AddrW-1:0] RegSweepNext = 23'h080;
  localparam logic [AddrW-1:0] RegUnmapped = 23'h0FC;
  localparam logic [AddrW-1:0] SeqTable0 = 23'h2000;
  localparam logic [AddrW-1:0] LawBase = 23'h400000;
  localparam logic [AddrW-1:0] LawStride = 23'h4000;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // PORTS
  logic clk_i = 1'b0;
  logic rst_ni;

  logic adc_strobe_i;
  logic [NCH*ADC_W-1:0] adc_data_i;
  logic [NCH-1:0] adc_ovr_i;
  logic [NCH-1:0] fire_o;
  logic trig_i;
  logic trig_o;

  logic [AddrW-1:0] s_axil_awaddr_i;
  logic s_axil_awvalid_i;
  logic s_axil_awready_o;
  logic [31:0] s_axil_wdata_i;
  logic [3:0] s_axil_wstrb_i;
  logic s_axil_wvalid_i;
  logic s_axil_wready_o;
  logic [1:0] s_axil_bresp_o;
  logic s_axil_bvalid_o;
  logic s_axil_bready_i;
  logic [AddrW-1:0] s_axil_araddr_i;
  logic s_axil_arvalid_i;
  logic s_axil_arready_o;
  logic [31:0] s_axil_rdata_o;
  logic [1:0] s_axil_rresp_o;
  logic s_axil_rvalid_o;
  logic s_axil_rready_i;

  logic [63:0] m_rec_tdata_o;
  logic [15:0] m_rec_tuser_o;
  logic m_rec_tlast_o;
  logic m_rec_tvalid_o;
  logic m_rec_tready_i;
  logic [63:0] m_gate_tdata_o;
  logic [15:0] m_gate_tuser_o;
  logic m_gate_tlast_o;
  logic m_gate_tvalid_o;
  logic m_gate_tready_i;
  logic irq_o;

  npa_top u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_strobe_i    (adc_strobe_i),
      .adc_data_i      (adc_data_i),
      .adc_ovr_i       (adc_ovr_i),
      .fire_o          (fire_o),
      .trig_i          (trig_i),
      .trig_o          (trig_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .m_rec_tdata_o   (m_rec_tdata_o),
      .m_rec_tuser_o   (m_rec_tuser_o),
      .m_rec_tlast_o   (m_rec_tlast_o),
      .m_rec_tvalid_o  (m_rec_tvalid_o),
      .m_rec_tready_i  (m_rec_tready_i),
      .m_gate_tdata_o  (m_gate_tdata_o),
      .m_gate_tuser_o  (m_gate_tuser_o),
      .m_gate_tlast_o  (m_gate_tlast_o),
      .m_gate_tvalid_o (m_gate_tvalid_o),
      .m_gate_tready_i (m_gate_tready_i),
      .irq_o           (irq_o)
  );

  // CLOCK AND ADC
  // The ADC delivers zeros on every fourth cycle, so every record and gate
  // field is zero and only the framing carries information.
  always #1.3 clk_i = ~clk_i;

  int unsigned cycle = 0;
  int unsigned error_count = 0;
  bit reset_done = 1'b0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $fatal(1, "GLS time-out after %0d cycles", cycle);
    end
  end

  always @(negedge clk_i) begin
    adc_strobe_i <= (cycle % CLK_PER_SAMPLE) == 0;
  end

  // CONTROL OUTPUTS
  // The outputs of the first group are low while reset is asserted.
  wire [NCH+8:0] reset_low_outputs = {
    fire_o,
    trig_o,
    irq_o,
    s_axil_awready_o,
    s_axil_wready_o,
    s_axil_bvalid_o,
    s_axil_arready_o,
    s_axil_rvalid_o,
    m_rec_tvalid_o,
    m_gate_tvalid_o
  };

  task automatic fail(input string text);
    error_count++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Each output group is reported once, at its first unknown cycle, and the
  // unknown cycles are counted.
  localparam int unsigned Groups = 7;
  localparam string GroupName[Groups] = '{
      "fire_o",
      "trig_o and irq_o",
      "AXI4-Lite ready and valid",
      "m_rec_tvalid_o",
      "m_rec_tlast_o",
      "m_gate_tvalid_o",
      "m_gate_tlast_o"
  };
  int unsigned unknown_cycles[Groups];

  always @(negedge clk_i) begin
    logic [Groups-1:0] unknown;
    unknown = {
      $isunknown(m_gate_tlast_o),
      $isunknown(m_gate_tvalid_o),
      $isunknown(m_rec_tlast_o),
      $isunknown(m_rec_tvalid_o),
      $isunknown(
          {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o, s_axil_rvalid_o}
      ),
      $isunknown({trig_o, irq_o}),
      $isunknown(fire_o)
    };
    for (int group = 0; group < Groups; group++) begin
      if (reset_done && unknown[group]) begin
        if (unknown_cycles[group] == 0) fail($sformatf("%s unknown", GroupName[group]));
        unknown_cycles[group]++;
      end
    end
  end

  // STREAM CAPTURE
  logic [63:0] record_data[$];
  logic [15:0] record_user[$];
  logic record_last[$];
  logic [63:0] gate_data[$];
  logic [15:0] gate_user[$];
  logic gate_last[$];

  always @(negedge clk_i) begin
    if (reset_done && m_rec_tvalid_o === 1'b1) begin
      record_data.push_back(m_rec_tdata_o);
      record_user.push_back(m_rec_tuser_o);
      record_last.push_back(m_rec_tlast_o);
    end
    if (reset_done && m_gate_tvalid_o === 1'b1) begin
      gate_data.push_back(m_gate_tdata_o);
      gate_user.push_back(m_gate_tuser_o);
      gate_last.push_back(m_gate_tlast_o);
    end
  end

  // AXI4-LITE MASTER
  // Inputs change on the falling edge and ready or valid is sampled there, so
  // a handshake seen at one falling edge completes on the rising edge after it.
  task automatic axi_write(input logic [AddrW-1:0] address, input logic [31:0] data,
                           output logic [1:0] response);
    bit address_taken;
    bit data_taken;
    @(negedge clk_i);
    s_axil_awaddr_i  = address;
    s_axil_awvalid_i = 1'b1;
    s_axil_wdata_i   = data;
    s_axil_wstrb_i   = 4'hF;
    s_axil_wvalid_i  = 1'b1;
    while (s_axil_awvalid_i || s_axil_wvalid_i) begin
      address_taken = s_axil_awvalid_i && s_axil_awready_o === 1'b1;
      data_taken = s_axil_wvalid_i && s_axil_wready_o === 1'b1;
      @(negedge clk_i);
      if (address_taken) s_axil_awvalid_i = 1'b0;
      if (data_taken) s_axil_wvalid_i = 1'b0;
    end
    while (s_axil_bvalid_o !== 1'b1) @(negedge clk_i);
    response = s_axil_bresp_o;
  endtask

  task automatic axi_read(input logic [AddrW-1:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    bit address_taken;
    @(negedge clk_i);
    s_axil_araddr_i  = address;
    s_axil_arvalid_i = 1'b1;
    while (s_axil_arvalid_i) begin
      address_taken = s_axil_arready_o === 1'b1;
      @(negedge clk_i);
      if (address_taken) s_axil_arvalid_i = 1'b0;
    end
    while (s_axil_rvalid_o !== 1'b1) @(negedge clk_i);
    data = s_axil_rdata_o;
    response = s_axil_rresp_o;
  endtask

  task automatic write_check(input logic [AddrW-1:0] address, input logic [31:0] data);
    logic [1:0] response;
    axi_write(address, data, response);
    if (response !== RespOkay) begin
      fail($sformatf("write 0x%06h: response %b, expected OKAY", address, response));
    end
  endtask

  task automatic read_check(input logic [AddrW-1:0] address, input logic [31:0] expected,
                            input logic [1:0] expected_response);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    if (data !== expected || response !== expected_response) begin
      fail($sformatf(
           "read 0x%06h: 0x%08h %b, expected 0x%08h %b",
           address,
           data,
           response,
           expected,
           expected_response
           ));
    end
  endtask

  // LAWS
  // Every knot has delay, slope and slope increment zero, the knot positions
  // lie past the record, and the aperture and the gates are off.
  task automatic write_law(input int unsigned law);
    logic [AddrW-1:0] base;
    base = LawBase + law * LawStride;
    for (int unsigned knot = 0; knot < 8; knot++) begin
      for (int unsigned channel = 0; channel < NCH; channel++) begin
        write_check(base + (128 * knot + channel) * 8, 32'h0);
        write_check(base + (128 * knot + channel) * 8 + 4, 32'h0);
      end
    end
    for (int unsigned channel = 0; channel < NCH; channel++) begin
      write_check(base + 23'h2000 + 4 * channel, {6'd0, 10'd512, 3'd0, 1'b1, 12'd0});
    end
    for (int unsigned word = 0; word < 4; word++) begin
      write_check(base + 23'h2200 + 4 * word, 32'hFFFF_FFFF);
    end
    for (int unsigned word = 0; word < 12; word++) begin
      write_check(base + 23'h2210 + 4 * word, 32'h0);
    end
  endtask

  // CHECKS OF THE SHOT
  task automatic check_records();
    int unsigned position = 0;
    int unsigned beats[NBEAM];
    bit closed[NBEAM];
    if (record_data.size() != NBEAM * (DataBeats + 1)) begin
      fail($sformatf("%0d record beats, expected %0d", record_data.size(), NBEAM * (DataBeats + 1)
           ));
    end
    foreach (record_data[index]) begin
      logic [15:0] user = record_user[index];
      int unsigned beam = user[12:10];
      if ($isunknown({record_data[index], user, record_last[index]}) || beam >= NBEAM) begin
        fail($sformatf(
             "record beat %0d unknown or of no beam: %h %h", index, record_data[index], user));
        continue;
      end
      if (user[7:0] != beam || user[9] || user[15:13] != 0 || closed[beam]) begin
        fail($sformatf("record beat %0d: tuser %h, beam %0d", index, user, beam));
      end
      if (beats[beam] < DataBeats) begin
        if (record_last[index] || record_data[index] != 0 || user[8] != (beats[beam] == 0)) begin
          fail($sformatf(
               "data beat %0d of beam %0d: %h tuser %h tlast %b",
               beats[beam],
               beam,
               record_data[index],
               user,
               record_last[index]
               ));
        end
      end else begin
        if (!record_last[index] || record_data[index] != 64'(RecordLength) || user[8]) begin
          fail($sformatf(
               "closing beat of beam %0d: %h tuser %h tlast %b",
               beam,
               record_data[index],
               user,
               record_last[index]
               ));
        end
        closed[beam] = 1'b1;
      end
      beats[beam]++;
    end
    for (int beam = 0; beam < NBEAM; beam++) begin
      if (!closed[beam]) fail($sformatf("record of beam %0d not closed", beam));
    end
  endtask

  task automatic check_gates();
    if (gate_data.size() != NBEAM * GateBeats) begin
      fail($sformatf("%0d gate beats, expected %0d", gate_data.size(), NBEAM * GateBeats));
    end
    foreach (gate_data[index]) begin
      int unsigned beat = index % GateBeats;
      int unsigned beam = gate_user[index][12:10];
      logic [63:0] expected;
      expected = beat == 0 ? {16'(RecordLength), 32'h0, 5'd0, 3'(beam), 8'(beam)} : 64'h0;
      if ($isunknown(
              {gate_data[index], gate_user[index], gate_last[index]}
          ) || gate_data[index] != expected || gate_user[index][7:0] != beam ||
              gate_user[index][8] != (beat == 0) || gate_user[index][9] ||
              gate_last[index] != (beat == GateBeats - 1)) begin
        fail($sformatf(
             "gate beat %0d: %h tuser %h tlast %b, expected %h",
             index,
             gate_data[index],
             gate_user[index],
             gate_last[index],
             expected
             ));
      end
    end
  endtask

  // TEST
  initial begin
    logic [31:0] data;
    logic [ 1:0] response;

    s_axil_awaddr_i = '0;
    s_axil_awvalid_i = 1'b0;
    s_axil_wdata_i = '0;
    s_axil_wstrb_i = '0;
    s_axil_wvalid_i = 1'b0;
    s_axil_bready_i = 1'b1;
    s_axil_araddr_i = '0;
    s_axil_arvalid_i = 1'b0;
    s_axil_rready_i = 1'b1;
    m_rec_tready_i = 1'b1;
    m_gate_tready_i = 1'b1;
    adc_strobe_i = 1'b0;
    adc_data_i = '0;
    adc_ovr_i = '0;
    trig_i = 1'b0;

    // Reset from X
    // rst_ni falls before the first clock edge, and every register holds X
    // until the reset reaches it.
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (2) @(negedge clk_i);
    if (reset_low_outputs !== '0) begin
      fail($sformatf("outputs in reset: %b, expected all low", reset_low_outputs));
    end
    repeat (6) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);
    reset_done = 1'b1;

    // Registers
    read_check(RegId, 32'h4E50_4101, RespOkay);
    read_check(RegParam0, {11'd0, 5'(ADC_W), 4'(NBEAM), 4'(CLK_PER_SAMPLE), 8'(NCH)}, RespOkay);
    read_check(RegParam1, {7'd0, 9'(NLAW), 16'(DLY_DEPTH)}, RespOkay);
    write_check(RegPrfPeriod, 32'h0001_2345);
    read_check(RegPrfPeriod, 32'h0001_2345, RespOkay);
    read_check(RegUnmapped, 32'h0, RespSlverr);

    // One shot of four beams
    for (int unsigned law = 0; law < NBEAM; law++) begin
      write_law(law);
    end
    write_check(SeqTable0, 32'h0);
    write_check(RegSweepNext, {7'd0, 9'd1, 13'd0, 1'b0, 1'b1, 1'b0});
    write_check(RegCmd, 32'h8);
    do begin
      axi_read(RegStatus, data, response);
    end while (data[4] !== 1'b0);
    write_check(RegIrqStatus, 32'hFF);
    write_check(RegIrqEnable, 32'h1);
    write_check(RegCtrl, 32'h2);
    write_check(RegPrfPeriod, 32'd400);
    write_check(RegCmd, 32'h1);

    while (irq_o !== 1'b1) @(negedge clk_i);
    repeat (50) @(negedge clk_i);
    read_check(RegIrqStatus, 32'h1, RespOkay);
    read_check(RegCntShots, 32'h1, RespOkay);
    read_check(RegStatus, 32'h40, RespOkay);
    check_records();
    check_gates();

    for (int group = 0; group < Groups; group++) begin
      if (unknown_cycles[group] != 0) begin
        $display("%s unknown in %0d of %0d cycles", GroupName[group], unknown_cycles[group], cycle);
      end
    end
    if (error_count == 0) begin
      $display("PASS gls after %0d cycles", cycle);
    end else begin
      $display("FAIL gls with %0d errors", error_count);
    end
    $finish;
  end

endmodule
