// Gate-level test of the reduced TFM engine: reset from X and one frame against the model.
`timescale 1ns / 1ps

module npa_tfm_gls_tb;

  localparam int unsigned NCH = 16;
  localparam int unsigned CLK_PER_SAMPLE = 2;
  localparam int unsigned ADC_W = 14;
  localparam int unsigned ASCAN_DEPTH = 512;
  localparam int unsigned NPIX_MAX = 4096;

  localparam int unsigned AddrW = 12;
  localparam int unsigned ModelChannels = 128;
  localparam int unsigned FireToStrobe = 2;
  localparam int unsigned CycleLimit = 40_000;
  localparam int unsigned StrobesBeforeArm = 200;

  // FRAME
  localparam int unsigned TxFirst = 3;
  localparam int unsigned TxCount = 2;
  localparam int unsigned TxStride = 5;
  localparam int unsigned Start = 4;
  localparam int unsigned Length = 64;
  localparam int unsigned GridNx = 16;
  localparam int unsigned GridNz = 4;
  localparam int unsigned ShotPeriod = 1500;
  localparam int unsigned FrameBeats = GridNx * GridNz / 4;

  // REGISTER MAP
  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegParam0 = 12'h004;
  localparam logic [AddrW-1:0] RegCtrl = 12'h010;
  localparam logic [AddrW-1:0] RegCmd = 12'h014;
  localparam logic [AddrW-1:0] RegStatus = 12'h018;
  localparam logic [AddrW-1:0] RegErr = 12'h01C;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [AddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [AddrW-1:0] RegCntFrames = 12'h040;
  localparam logic [AddrW-1:0] RegCntShots = 12'h044;
  localparam logic [AddrW-1:0] RegCntOverrun = 12'h048;
  localparam logic [AddrW-1:0] RegTxList = 12'h100;
  localparam logic [AddrW-1:0] RegStart = 12'h104;
  localparam logic [AddrW-1:0] RegLength = 12'h108;
  localparam logic [AddrW-1:0] RegGridNx = 12'h110;
  localparam logic [AddrW-1:0] RegGridNz = 12'h114;
  localparam logic [AddrW-1:0] RegShotPeriod = 12'h138;
  localparam logic [AddrW-1:0] TabRxWeight = 12'h400;
  localparam logic [AddrW-1:0] TabTxWeight = 12'h600;

  localparam logic [31:0] CmdArm = 32'h1;
  localparam logic [31:0] CmdCommit = 32'h8;
  localparam logic [1:0] RespOkay = 2'b00;

  // MODEL
  import "DPI-C" function chandle npa_tfm_model_new(
    input int nch,
    input int cps,
    input int adc_w,
    input int ascan_depth,
    input int npix_max
  );
  import "DPI-C" function int npa_tfm_model_axi_write(
    input chandle m,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function void npa_tfm_model_strobe(
    input chandle m,
    input int adc[ModelChannels],
    input int ovr[ModelChannels]
  );
  import "DPI-C" function void npa_tfm_model_fire(
    input chandle m,
    input int element,
    input longint fire_index
  );
  import "DPI-C" function int npa_tfm_model_check_beat(
    input chandle m,
    input longint tdata,
    input int tuser,
    input int tlast,
    output longint expected_data,
    output int expected_user,
    output int expected_last,
    output int frame,
    output int beat
  );
  import "DPI-C" function int npa_tfm_model_beats_outstanding(input chandle m);
  import "DPI-C" function int npa_tfm_model_problems(input chandle m);

  chandle model;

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

  logic [63:0] m_img_tdata_o;
  logic [3:0] m_img_tuser_o;
  logic m_img_tlast_o;
  logic m_img_tvalid_o;
  logic m_img_tready_i;
  logic irq_o;

  // The RTL takes the reduced sizes as parameters, and the netlist has them built in.
`ifdef NPA_GLS_RTL
  npa_tfm_top #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH),
      .NPIX_MAX      (NPIX_MAX)
  ) u_dut (
`else
  npa_tfm_top u_dut (
`endif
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
      .m_img_tdata_o   (m_img_tdata_o),
      .m_img_tuser_o   (m_img_tuser_o),
      .m_img_tlast_o   (m_img_tlast_o),
      .m_img_tvalid_o  (m_img_tvalid_o),
      .m_img_tready_i  (m_img_tready_i),
      .irq_o           (irq_o)
  );

  // CLOCK
  always #1.3 clk_i = ~clk_i;

  int unsigned cycle = 0;
  int unsigned error_count = 0;
  bit reset_done = 1'b0;
  bit strobes_on = 1'b0;
  bit stall_on = 1'b0;

  function automatic void fail(input string text);
    error_count++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // ADC AND OUTPUT READY
  // Inputs change on the falling edge. The ADC words are drawn afresh for every
  // strobe, and the stream is ready on about two cycles of three.
  always @(negedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) $fatal(1, "GLS time-out after %0d cycles", cycle);
    adc_strobe_i <= strobes_on && (cycle % CLK_PER_SAMPLE) == 0;
    for (int channel = 0; channel < NCH; channel++) begin
      adc_data_i[channel*ADC_W+:ADC_W] <= ADC_W'($urandom);
    end
    m_img_tready_i <= stall_on ? 1'b0 : ($urandom_range(0, 2) != 0);
  end

  // MONITOR
  // Runs shortly before each rising edge on the settled values of the cycle.
  // A strobe reaches the model ahead of the fire that it times.
  longint wall = 0;
  longint strobe_wall[16];
  logic [NCH-1:0] fire_q = '0;
  int unsigned beats_seen = 0;
  int unsigned fires = 0;

  localparam int unsigned Groups = 5;
  localparam string GroupName[Groups] = '{
      "fire_o",
      "trig_o and irq_o",
      "AXI4-Lite ready and valid",
      "m_img_tvalid_o",
      "m_img_tlast_o"
  };
  int unsigned unknown_cycles[Groups];

  always @(negedge clk_i) begin
    #1.2;
    if (reset_done) monitor_cycle();
  end

  function automatic void monitor_cycle();
    int adc[ModelChannels];
    int ovr[ModelChannels];
    logic [Groups-1:0] unknown;

    // Known control outputs
    unknown = {
      $isunknown(m_img_tlast_o),
      $isunknown(m_img_tvalid_o),
      $isunknown(
          {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o, s_axil_rvalid_o}
      ),
      $isunknown({trig_o, irq_o}),
      $isunknown(fire_o)
    };
    for (int group = 0; group < Groups; group++) begin
      if (unknown[group]) begin
        if (unknown_cycles[group] == 0) fail($sformatf("%s unknown", GroupName[group]));
        unknown_cycles[group]++;
      end
    end

    // ADC port
    strobe_wall[cycle%16] = -1;
    if (adc_strobe_i) begin
      for (int channel = 0; channel < ModelChannels; channel++) begin
        adc[channel] = channel < NCH ? int'(adc_data_i[channel*ADC_W+:ADC_W]) : 0;
        ovr[channel] = 0;
      end
      npa_tfm_model_strobe(model, adc, ovr);
      strobe_wall[cycle%16] = wall;
      wall++;
    end

    // Pulser
    if (fire_o !== '0 && fire_q === '0 && !$isunknown(fire_o)) begin
      int element = -1;
      longint fire_index;
      for (int channel = 0; channel < NCH; channel++) if (fire_o[channel]) element = channel;
      fire_index = strobe_wall[(cycle-FireToStrobe)%16];
      fires++;
      if (fire_index < 0) begin
        fail($sformatf("element %0d fired with no strobe %0d cycles before", element, FireToStrobe));
      end else begin
        npa_tfm_model_fire(model, element, fire_index);
      end
    end
    fire_q = fire_o;

    // Image stream
    if (m_img_tvalid_o === 1'b1 && m_img_tready_i) check_beat();
  endfunction

  function automatic void check_beat();
    longint expected_data;
    int expected_user;
    int expected_last;
    int frame;
    int beat;
    int result;
    if ($isunknown({m_img_tdata_o, m_img_tuser_o, m_img_tlast_o})) begin
      fail($sformatf("beat %0d unknown: %h tuser %b tlast %b", beats_seen, m_img_tdata_o,
                     m_img_tuser_o, m_img_tlast_o));
    end
    result = npa_tfm_model_check_beat(model, longint'(m_img_tdata_o), int'(m_img_tuser_o),
                                      int'(m_img_tlast_o), expected_data, expected_user,
                                      expected_last, frame, beat);
    if (result != 0) begin
      fail($sformatf("beat %0d: %h tuser %h tlast %b, expected %h tuser %h tlast %0d",
                     beats_seen, m_img_tdata_o, m_img_tuser_o, m_img_tlast_o, expected_data,
                     expected_user, expected_last));
    end
    beats_seen++;
  endfunction

  // AXI4-LITE MASTER
  // A handshake seen at one falling edge completes on the rising edge after it.
  // A write reaches the model once its response has come.
  task automatic axi_write(input logic [AddrW-1:0] address, input logic [31:0] data);
    bit address_taken;
    bit data_taken;
    int model_response;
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
    model_response = npa_tfm_model_axi_write(model, int'(address), int'(data), 4'hF);
    if (s_axil_bresp_o !== RespOkay || model_response != 0) begin
      fail($sformatf("write 0x%03h: response %b, model %0d, expected OKAY", address,
                     s_axil_bresp_o, model_response));
    end
  endtask

  task automatic axi_read(input logic [AddrW-1:0] address, output logic [31:0] data);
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
    if (s_axil_rresp_o !== RespOkay) begin
      fail($sformatf("read 0x%03h: response %b, expected OKAY", address, s_axil_rresp_o));
    end
  endtask

  task automatic read_check(input logic [AddrW-1:0] address, input logic [31:0] expected);
    logic [31:0] data;
    axi_read(address, data);
    if (data !== expected) begin
      fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", address, data, expected));
    end
  endtask

  // TEST
  initial begin
    logic [31:0] data;

    model = npa_tfm_model_new(NCH, CLK_PER_SAMPLE, ADC_W, ASCAN_DEPTH, NPIX_MAX);
    if (model == null) $fatal(1, "no model");
    for (int slot = 0; slot < 16; slot++) strobe_wall[slot] = -1;

    s_axil_awaddr_i = '0;
    s_axil_awvalid_i = 1'b0;
    s_axil_wdata_i = '0;
    s_axil_wstrb_i = '0;
    s_axil_wvalid_i = 1'b0;
    s_axil_bready_i = 1'b1;
    s_axil_araddr_i = '0;
    s_axil_arvalid_i = 1'b0;
    s_axil_rready_i = 1'b1;
    m_img_tready_i = 1'b0;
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
    if ({fire_o, trig_o, irq_o, s_axil_bvalid_o, s_axil_rvalid_o, m_img_tvalid_o} !== '0) begin
      fail($sformatf("fire_o %b, trig_o %b, irq_o %b, bvalid %b, rvalid %b, tvalid %b in reset",
                     fire_o, trig_o, irq_o, s_axil_bvalid_o, s_axil_rvalid_o, m_img_tvalid_o));
    end
    repeat (6) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);
    reset_done = 1'b1;

    // Identity
    read_check(RegId, 32'h4E50_5401);
    read_check(RegParam0, {15'd0, 5'(ADC_W), 4'(CLK_PER_SAMPLE), 8'(NCH)});

    // Settings
    write_check_all();
    write_check(RegCmd, CmdCommit);
    do axi_read(RegStatus, data); while (data[4] !== 1'b0);
    read_check(RegErr, 32'h0);

    // The strobes run for a while before the arm, so the channel filters hold
    // strobed samples only.
    strobes_on = 1'b1;
    repeat (StrobesBeforeArm * CLK_PER_SAMPLE) @(negedge clk_i);
    write_check(RegIrqStatus, 32'hFF);
    write_check(RegIrqEnable, 32'h1);
    write_check(RegCmd, CmdArm);

    // A stall of the stream from the second shot on holds back the first beats.
    while (fires < TxCount) @(negedge clk_i);
    stall_on = 1'b1;
    repeat (600) @(negedge clk_i);
    stall_on = 1'b0;

    while (irq_o !== 1'b1) @(negedge clk_i);
    while (npa_tfm_model_beats_outstanding(model) != 0) @(negedge clk_i);
    repeat (20) @(negedge clk_i);
    read_check(RegIrqStatus, 32'h1);
    read_check(RegCntFrames, 32'h1);
    read_check(RegCntShots, 32'(TxCount));
    read_check(RegCntOverrun, 32'h0);
    read_check(RegErr, 32'h0);
    if (beats_seen != FrameBeats) fail($sformatf("%0d beats, expected %0d", beats_seen, FrameBeats));
    if (npa_tfm_model_problems(model) != 0) fail("the model saw faults in the event sequence");

    for (int group = 0; group < Groups; group++) begin
      if (unknown_cycles[group] != 0) begin
        $display("%s unknown in %0d of %0d cycles", GroupName[group], unknown_cycles[group], cycle);
      end
    end
    if (error_count == 0) begin
      $display("PASS gls after %0d cycles, %0d beats", cycle, beats_seen);
    end else begin
      $display("FAIL gls with %0d errors", error_count);
    end
    $finish;
  end

  task automatic write_check(input logic [AddrW-1:0] address, input logic [31:0] data);
    axi_write(address, data);
  endtask

  // Two transmits, so the image memory is written by the first and read back by the second.
  task automatic write_check_all();
    write_check(RegCtrl, 32'h0);
    write_check(RegTxList, {8'd0, 8'(TxStride), 8'(TxCount), 8'(TxFirst)});
    write_check(RegStart, 32'(Start));
    write_check(RegLength, 32'(Length));
    write_check(RegGridNx, 32'(GridNx));
    write_check(RegGridNz, 32'(GridNz));
    write_check(RegShotPeriod, 32'(ShotPeriod));
    for (int lane = 0; lane < NCH; lane++) begin
      write_check(TabRxWeight + AddrW'(4 * lane), 32'((149 * lane + 211) % 1024));
      write_check(TabTxWeight + AddrW'(4 * lane), 32'(1023 - 37 * lane));
    end
  endtask

endmodule
