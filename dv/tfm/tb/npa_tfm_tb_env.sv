// Drivers, monitors and scoreboard of the TFM engine testbench.
`timescale 1ns / 1ps
package npa_tfm_tb_env_pkg;
  import npa_tfm_model_dpi_pkg::*;

  localparam int MaxNch = 128;
  localparam int HilbertDelay = 31;
  localparam int SetupCycles = 64;
  localparam int FireToStrobe = 2;
  localparam int FifoBeats = 512;

  // Pipeline constants of the processing schedule
  function automatic int d_setup(int nch);
    return $clog2(nch) + 30;
  endfunction

  function automatic int t_cap(int cps);
    return cps + 10 + $clog2((16 + cps - 1) / cps);
  endfunction

  function automatic int t_proc_last(int nch);
    return 3 * $clog2(nch) + 72;
  endfunction

  // REGISTER MAP
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegParam0 = 'h004;
  localparam int unsigned RegParam1 = 'h008;
  localparam int unsigned RegParam2 = 'h00C;
  localparam int unsigned RegCtrl = 'h010;
  localparam int unsigned RegCmd = 'h014;
  localparam int unsigned RegStatus = 'h018;
  localparam int unsigned RegErr = 'h01C;
  localparam int unsigned RegIrqStatus = 'h020;
  localparam int unsigned RegIrqEnable = 'h024;
  localparam int unsigned RegOvrCh = 'h030;
  localparam int unsigned RegCntFrames = 'h040;
  localparam int unsigned RegCntShots = 'h044;
  localparam int unsigned RegCntOverrun = 'h048;
  localparam int unsigned RegCntDropped = 'h04C;
  localparam int unsigned RegWdog = 'h064;
  localparam int unsigned RegTxList = 'h100;
  localparam int unsigned RegStart = 'h104;
  localparam int unsigned RegLength = 'h108;
  localparam int unsigned RegT0 = 'h10C;
  localparam int unsigned RegGridNx = 'h110;
  localparam int unsigned RegGridNz = 'h114;
  localparam int unsigned RegPitchM = 'h118;
  localparam int unsigned RegXOff = 'h11C;
  localparam int unsigned RegZ0 = 'h120;
  localparam int unsigned RegDx = 'h124;
  localparam int unsigned RegDz = 'h128;
  localparam int unsigned RegAperture = 'h12C;
  localparam int unsigned RegOutShift = 'h130;
  localparam int unsigned RegFireWidth = 'h134;
  localparam int unsigned RegShotPeriod = 'h138;
  localparam int unsigned RegDcShift = 'h13C;
  localparam int unsigned RegRxWeight = 'h400;
  localparam int unsigned RegTxWeight = 'h600;
  localparam int unsigned RegGainTrim = 'h800;
  localparam int unsigned RegHilbert = 'hA00;

  localparam int unsigned CtrlTrigExt = 'h1;
  localparam int unsigned CtrlContinuous = 'h2;
  localparam int unsigned CtrlTrigOutEn = 'h4;
  localparam int unsigned CmdArm = 'h1;
  localparam int unsigned CmdDisarm = 'h2;
  localparam int unsigned CmdAbort = 'h4;
  localparam int unsigned CmdCommit = 'h8;
  localparam int unsigned StatusArmed = 'h1;
  localparam int unsigned StatusPhase = 'h6;
  localparam int unsigned StatusInFrame = 'h8;
  localparam int unsigned StatusCommitPending = 'h10;
  localparam int unsigned StatusOutEmpty = 'h20;
  localparam int unsigned ErrStrobe = 'h1;
  localparam int unsigned ErrOverrange = 'h2;
  localparam int unsigned ErrWdog = 'h4;
  localparam int unsigned ErrCommitRefused = 'h8;
  localparam int unsigned ErrArmRefused = 'h10;
  localparam int unsigned IrqFrameEnd = 'h1;
  localparam int unsigned IrqError = 'h2;
  localparam int unsigned IrqOverrun = 'h4;
  localparam int unsigned IrqDrop = 'h8;
  localparam int unsigned IrqCommit = 'h10;
  localparam int unsigned IrqAbortEnd = 'h20;
  localparam int UserTruncated = 8;

  localparam int RespOkay = 0;
  localparam int RespSlverr = 2;

  // Frame settings as the testbench writes them
  typedef struct {
    int tx_first;
    int tx_count;
    int tx_stride;
    int start;
    int length;
    int t0;
    int nx;
    int nz;
    int pitch_m;
    int x_off;
    int z0;
    int dx;
    int dz;
    int aperture;
    int out_shift;
    int fire_width;
    int unsigned shot_period;
    int dc_shift;
  } grid_t;

  // Echo of one point reflector, placed at a pixel of the grid
  typedef struct {
    bit   on;
    int   column;
    int   row;
    int   amplitude;  // ADC counts
  } reflector_t;

  class npa_tfm_env;
    virtual npa_tfm_tb_if vif;
    chandle model;
    string test_name;
    int seed;
    int nch;
    int cps;
    int adc_w;
    int ascan_depth;
    int npix_max;

    // Settings written and committed by the testbench
    grid_t grid;
    grid_t active;
    int unsigned ctrl;

    // Time base
    longint cycle;
    longint wall;
    longint strobe_wall[16];
    longint last_strobe_cycle;
    int accepted_edges;

    // ADC driver
    bit adc_run;
    int adc_phase;
    bit adc_constant;
    int constant_value;
    int noise_amplitude;
    int dc_offset[MaxNch];
    int wavelet[32];
    reflector_t reflector;
    longint arrival[MaxNch];
    longint early_strobe_at;   // a strobe one cycle after the first regular strobe from here
    longint forced_strobe_at;  // a strobe in exactly this cycle
    bit strobe_driven_q;
    int ovr_channel;
    int first_strobe_boost;  // added to wall index 0 of every channel
    longint ovr_at_wall;

    // Pulser monitor
    logic [MaxNch-1:0] fire_q;
    int fire_element;
    longint fires;
    longint fire_cycle_log[$];
    longint trig_in_cycle;
    bit trig_q;

    // Image stream sink and monitor
    int ready_percent;
    int ready_force;  // -1 follows ready_percent and the stall window
    int ready_credit;  // while groups are left, ready only at this count or above (-1 off)
    longint stall_from;
    longint stall_until;
    longint beats_seen;
    longint beats_lit;
    longint frames_seen;
    longint closing_seen;
    longint last_beat_cycle;
    longint frame_end_cycle[$];
    int beats_in_frame;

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
    int unsigned read_data_model;
    int read_resp_model;
    int axi_skew;

    // Inputs of the cycle before, which the model steps one cycle behind the
    // monitor, once the served write or read of that cycle is known
    bit step_valid;
    bit step_strobe;
    int step_adc[128];
    int step_ovr[128];
    bit step_trig;
    bit step_beat;
    bit step_closing;
    longint reads_checked;
    longint cycles_compared;

    // Reads at random times from a process of their own
    bit reader_run;
    bit reader_busy;
    int reader_gap;

    int errors;
    longint cycle_limit;

    function new(virtual npa_tfm_tb_if vif, string test_name, int seed, int nch, int cps, int adc_w,
                 int ascan_depth, int npix_max);
      this.vif = vif;
      this.test_name = test_name;
      this.seed = seed;
      this.nch = nch;
      this.cps = cps;
      this.adc_w = adc_w;
      this.ascan_depth = ascan_depth;
      this.npix_max = npix_max;
      model = npa_tfm_model_new(nch, cps, adc_w, ascan_depth, npix_max);
      if (model == null) $fatal(1, "the model refused the build parameters");
      for (int n = 0; n < 32; n++) begin
        real phase;
        phase = real'(n - 16);
        wavelet[n] = int'(1000.0 * $cos(0.8 * phase) * $exp(-phase * phase / 30.0));
      end
      for (int c = 0; c < MaxNch; c++) dc_offset[c] = 0;
      noise_amplitude = 8;
      ready_percent = 100;
      ready_force = -1;
      ready_credit = -1;
      cycle_limit = 2_000_000;
      early_strobe_at = -1;
      forced_strobe_at = -1;
      ovr_at_wall = -1;
      clear_state();
      grid = default_grid();
      active = grid;
    endfunction

    function grid_t default_grid();
      grid_t g;
      g.tx_first = 0;
      g.tx_count = nch;
      g.tx_stride = 1;
      g.start = 0;
      g.length = ascan_depth;
      g.t0 = 0;
      g.nx = 16;
      g.nz = 16;
      g.pitch_m = 1;
      g.x_off = 0;
      g.z0 = 0;
      g.dx = 1024;
      g.dz = 1024;
      g.aperture = 4095;
      g.out_shift = 0;
      g.fire_width = 8;
      g.shot_period = 0;
      g.dc_shift = 0;
      return g;
    endfunction

    // State that a reset of the block clears
    function void clear_state();
      wall = 0;
      for (int n = 0; n < 16; n++) strobe_wall[n] = -1;
      last_strobe_cycle = -100;
      fire_q = '0;
      trig_q = 1'b0;
      aw_done = 1'b0;
      w_done = 1'b0;
      ar_done = 1'b0;
      bvalid_q = 1'b0;
      rvalid_q = 1'b0;
      beats_in_frame = 0;
      step_valid = 1'b0;
      for (int c = 0; c < MaxNch; c++) arrival[c] = -1000;
      grid = default_grid();
      active = grid;
      ctrl = 0;
    endfunction

    function void fail(string text);
      errors++;
      $error("%s: cycle %0d: %s", test_name, cycle, text);
      if (errors >= 20) $fatal(1, "%s: too many failures", test_name);
    endfunction

    // PROCESSES
    task start();
      fork
        monitor_loop();
        adc_loop();
        sink_loop();
      join_none
    endtask

    task monitor_loop();
      forever begin
        @(posedge vif.clk);
        monitor_cycle();
      end
    endtask

    // MONITOR
    // Runs at every rising edge on the values of the cycle just ended. The model
    // steps through the cycle before, whose served write and read show by the
    // BVALID and RVALID that rise in this one, and then predicts this cycle's
    // outputs.
    function void monitor_cycle();
      bit accepted;
      cycle++;
      if (cycle > cycle_limit) $fatal(1, "%s: time-out after %0d cycles", test_name, cycle);

      if (!vif.rst_n) begin
        if (accepted_edges != 0 || cycle == 1) begin
          npa_tfm_model_reset(model);
          clear_state();
        end
        accepted_edges = 0;
        step_valid = 1'b0;
      end
      accepted = vif.rst_n && vif.reset_edges >= 2;
      if (!accepted) return;
      accepted_edges++;

      monitor_axi();
      step_model();
      monitor_axi_after();
      compare_outputs();

      // ADC port
      strobe_wall[cycle % 16] = -1;
      step_strobe = vif.adc_strobe === 1'b1;
      if (step_strobe) begin
        for (int c = 0; c < 128; c++) begin
          step_adc[c] = c < nch ? int'(vif.adc_data[c]) & ((1 << adc_w) - 1) : 0;
          step_ovr[c] = c < nch ? int'(vif.adc_ovr[c]) : 0;
        end
        strobe_wall[cycle % 16] = wall;
        last_strobe_cycle = cycle;
        wall++;
      end
      step_trig = vif.trig_in === 1'b1;
      step_beat = vif.img_tvalid === 1'b1 && vif.img_tready === 1'b1;
      step_closing = step_beat && int'(vif.img_tuser) == UserTruncated && vif.img_tdata == '0 &&
                     vif.img_tlast === 1'b1;
      step_valid = 1'b1;

      monitor_pulser();
      monitor_stream();
    endfunction

    // One model cycle for the cycle before, with the write and read it served
    function void step_model();
      bit write;
      bit read;
      int read_resp;
      int read_data;
      int read_known;
      int write_resp;
      write = vif.bvalid === 1'b1 && !bvalid_q && aw_done && w_done;
      read = vif.rvalid === 1'b1 && !rvalid_q && ar_done;
      if (!step_valid) begin
        if (write || read) fail("a write or read served in the first cycle after reset");
        return;
      end
      npa_tfm_model_step(model, int'(step_strobe), step_adc, step_ovr, int'(step_trig),
                         int'(step_beat), int'(step_closing), int'(write), int'(aw_addr),
                         int'(w_data), int'(w_strb), int'(read), int'(ar_addr), read_resp,
                         read_data, read_known, write_resp);
      if (write) begin
        write_resp_model = write_resp;
        if (int'(vif.bresp) != write_resp) begin
          fail($sformatf("write %h data %h strobes %b: expected BRESP %0d, seen %0d", aw_addr,
                         w_data, w_strb, write_resp, vif.bresp));
        end
      end
      if (read) begin
        int unsigned known;
        int unsigned expected;
        known = read_known;
        expected = read_data;
        read_data_model = read_data;
        read_resp_model = read_resp;
        reads_checked++;
        if (int'(vif.rresp) != read_resp) begin
          fail($sformatf("read %h: expected RRESP %0d, seen %0d", ar_addr, read_resp, vif.rresp));
        end
        if ((vif.rdata & known) != (expected & known)) begin
          fail($sformatf("read %h served in cycle %0d: expected %h, seen %h (bits compared %h)",
                         ar_addr, cycle - 1, expected & known, vif.rdata & known, known));
        end
      end
    endfunction

    // Pulser, trigger out and interrupt, every cycle
    function void compare_outputs();
      logic [MaxNch-1:0] expected_fire;
      int element;
      cycles_compared++;
      element = npa_tfm_model_fire_element(model);
      expected_fire = '0;
      if (element >= 0) expected_fire[element] = 1'b1;
      if (vif.fire !== expected_fire) begin
        fail($sformatf("fire_o %h, expected %h", vif.fire, expected_fire));
      end
      if (vif.trig_out !== 1'(npa_tfm_model_trig_out(model))) begin
        fail($sformatf("trig_o %b, expected %0d", vif.trig_out, npa_tfm_model_trig_out(model)));
      end
      if (vif.irq !== 1'(npa_tfm_model_irq(model))) begin
        fail($sformatf("irq_o %b, expected %0d", vif.irq, npa_tfm_model_irq(model)));
      end
    endfunction

    // The echo follows each fire seen at the port.
    function void monitor_pulser();
      logic [MaxNch-1:0] now;
      now = vif.fire;
      if (now != '0 && fire_q == '0) begin
        longint fire_index;
        fire_element = -1;
        for (int c = 0; c < nch; c++) if (now[c]) fire_element = c;
        fire_index = strobe_wall[(cycle - FireToStrobe) % 16];
        fires++;
        fire_cycle_log.push_back(cycle);
        if (fire_index < 0) begin
          fail($sformatf("element %0d fired with no strobe %0d cycles before", fire_element,
                         FireToStrobe));
        end else begin
          place_echo(fire_element, fire_index);
        end
      end
      fire_q = now;
      if (vif.trig_in === 1'b1 && !trig_q) trig_in_cycle = cycle;
      trig_q = vif.trig_in === 1'b1;
    endfunction

    function void monitor_stream();
      longint expected_data;
      int expected_user;
      int expected_last;
      int frame;
      int beat;
      int result;
      if (!(vif.img_tvalid === 1'b1 && vif.img_tready === 1'b1)) return;
      result = npa_tfm_model_check_beat(model, longint'(vif.img_tdata), int'(vif.img_tuser),
                                        int'(vif.img_tlast), expected_data, expected_user,
                                        expected_last, frame, beat);
      beats_seen++;
      beats_in_frame++;
      if (vif.img_tdata != '0) beats_lit++;
      last_beat_cycle = cycle;
      if (result != 0) begin
        fail($sformatf({"image beat %0d of frame %0d (%0d beats into it): expected tdata %h tuser %h ",
                        "tlast %0d, seen tdata %h tuser %h tlast %0d"}, beats_seen, frame,
                       beats_in_frame - 1, expected_data, expected_user, expected_last,
                       vif.img_tdata, vif.img_tuser, vif.img_tlast));
      end
      if (vif.img_tlast === 1'b1) begin
        frames_seen++;
        if (int'(vif.img_tuser) == UserTruncated && vif.img_tdata == '0) closing_seen++;
        frame_end_cycle.push_back(cycle);
        beats_in_frame = 0;
      end
    endfunction

    // Handshakes of the register port. The write or read that a rising BVALID
    // or RVALID shows was served in the cycle before.
    function void monitor_axi();
      if (vif.bvalid === 1'b1 && !bvalid_q && !(aw_done && w_done)) begin
        fail("BVALID with no write address and data taken");
      end
      if (vif.rvalid === 1'b1 && !rvalid_q && !ar_done) fail("RVALID with no read address taken");
    endfunction

    // Runs after the model step of the cycle.
    function void monitor_axi_after();
      if (vif.bvalid === 1'b1 && !bvalid_q) begin
        aw_done = 1'b0;
        w_done = 1'b0;
      end
      bvalid_q = vif.bvalid === 1'b1 && vif.bready !== 1'b1;
      if (vif.rvalid === 1'b1 && !rvalid_q) ar_done = 1'b0;
      rvalid_q = vif.rvalid === 1'b1 && vif.rready !== 1'b1;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        if (aw_done) fail("a second write address taken before the first write was served");
        aw_addr = int'(vif.awaddr);
        aw_done = 1'b1;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (w_done) fail("a second write data beat taken before the first write was served");
        w_data = vif.wdata;
        w_strb = vif.wstrb;
        w_done = 1'b1;
      end
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        ar_addr = int'(vif.araddr);
        ar_done = 1'b1;
      end
    endfunction

    // ADC DRIVER
    // Noise, the echo of one point reflector, a DC offset per channel, and the
    // overrange bit where a sample clips.
    function void place_echo(int element, longint fire_index);
      real depth;
      real transmit;
      if (!reflector.on) return;
      depth = (real'(active.z0) + real'(reflector.row) * real'(active.dz)) / 1024.0;
      transmit = lateral_delay(reflector.column - active.pitch_m * element, depth);
      for (int c = 0; c < nch; c++) begin
        real receive;
        receive = lateral_delay(reflector.column - active.pitch_m * c, depth);
        arrival[c] = fire_index + longint'(transmit + receive + real'(active.t0) / 1024.0);
      end
    endfunction

    function real lateral_delay(int lattice, real depth);
      real x;
      x = (real'(active.x_off) + real'(lattice) * real'(active.dx)) / 1024.0;
      return $sqrt(x * x + depth * depth);
    endfunction

    function void adc_word(int c, longint index, output logic [15:0] word, output logic over);
      int top;
      int value;
      top = (1 << (adc_w - 1)) - 1;
      if (adc_constant) begin
        value = constant_value;
      end else begin
        value = dc_offset[c] + (index == 0 ? first_strobe_boost : 0);
        if (noise_amplitude > 0) value += $urandom_range(2 * noise_amplitude) - noise_amplitude;
        if (index - arrival[c] + 16 >= 0 && index - arrival[c] + 16 < 32) begin
          value += wavelet[index-arrival[c]+16] * reflector.amplitude / 1000;
        end
      end
      over = value > top || value < -top - 1;
      if (value > top) value = top;
      if (value < -top - 1) value = -top - 1;
      if (c == ovr_channel && index == ovr_at_wall) over = 1'b1;
      word = 16'(value);
    endfunction

    task adc_loop();
      forever begin
        @(negedge vif.clk);
        drive_strobe();
      end
    endtask

    function void drive_strobe();
      bit strobe;
      strobe = 1'b0;
      if (adc_run) begin
        strobe = adc_phase == 0;
        adc_phase = (adc_phase + 1) % cps;
      end
      if (early_strobe_at >= 0 && cycle + 1 >= early_strobe_at && strobe_driven_q) begin
        strobe = 1'b1;
        early_strobe_at = -1;
      forced_strobe_at = -1;
      end
      if (cycle + 1 == forced_strobe_at) begin
        strobe = 1'b1;
        adc_phase = 1 % cps;
      end
      strobe_driven_q = strobe;
      vif.adc_strobe = strobe;
      if (strobe) begin
        for (int c = 0; c < nch; c++) begin
          logic [15:0] word;
          logic over;
          adc_word(c, wall, word, over);
          vif.adc_data[c] = word;
          vif.adc_ovr[c] = over;
        end
      end else begin
        vif.adc_ovr = '0;
      end
    endfunction

    // IMAGE STREAM SINK
    // Committed beats of the credit gate in the next cycle, from the model's
    // count of this cycle, its issue in this cycle and the beat taken in it
    function int committed_next();
      return npa_tfm_model_committed_beats(model) + npa_tfm_model_group_due(model) -
             (step_beat ? 1 : 0);
    endfunction

    task sink_loop();
      forever begin
        @(negedge vif.clk);
        if (ready_force >= 0) begin
          vif.img_tready = ready_force[0];
        end else if (ready_credit >= 0 &&
                     npa_tfm_model_groups_left(model) > npa_tfm_model_group_due(model)) begin
          vif.img_tready = committed_next() >= ready_credit && $urandom_range(99) < ready_percent;
        end else if (cycle + 1 >= stall_from && cycle + 1 < stall_until) begin
          vif.img_tready = 1'b0;
        end else if (ready_percent >= 100) begin
          vif.img_tready = 1'b1;
        end else begin
          vif.img_tready = $urandom_range(99) < ready_percent;
        end
      end
    endtask

    // REGISTER PORT DRIVER
    // Returns a response of -1 when a reset cuts the transfer off.
    // With at_negedge set the caller is already at a falling edge, so the
    // handshake can complete at the next rising edge.
    task axi_write_raw(input int unsigned addr, input int unsigned data, input bit [3:0] strb,
                       output int resp, input bit at_negedge = 1'b0);
      bit aw_taken;
      bit w_taken;
      int wait_cycles;
      if (!at_negedge) @(negedge vif.clk);
      vif.awaddr = 12'(addr);
      vif.wdata = data;
      vif.wstrb = strb;
      vif.bready = 1'b1;
      vif.awvalid = axi_skew >= 0;
      vif.wvalid = axi_skew <= 0;
      aw_taken = 1'b0;
      w_taken = 1'b0;
      wait_cycles = 0;
      resp = -1;
      while (!(aw_taken && w_taken)) begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.awvalid && vif.awready) aw_taken = 1'b1;
        if (vif.wvalid && vif.wready) w_taken = 1'b1;
        @(negedge vif.clk);
        wait_cycles++;
        if (aw_taken) vif.awvalid = 1'b0;
        if (w_taken) vif.wvalid = 1'b0;
        if (!aw_taken && wait_cycles >= -axi_skew) vif.awvalid = 1'b1;
        if (!w_taken && wait_cycles >= axi_skew) vif.wvalid = 1'b1;
        if (wait_cycles > 1000) $fatal(1, "%s: write %h not taken", test_name, addr);
      end
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      if (!vif.rst_n) return;
      wait_cycles = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.bvalid && vif.bready) begin
          resp = int'(vif.bresp);
          break;
        end
        if (++wait_cycles > 1000) $fatal(1, "%s: no write response for %h", test_name, addr);
      end
      @(negedge vif.clk);
      vif.bready = 1'b0;
    endtask

    task axi_read_raw(input int unsigned addr, output int unsigned data, output int resp);
      int wait_cycles;
      @(negedge vif.clk);
      vif.araddr = 12'(addr);
      vif.arvalid = 1'b1;
      vif.rready = 1'b1;
      resp = -1;
      data = 0;
      wait_cycles = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.arready) break;
        if (++wait_cycles > 1000) $fatal(1, "%s: read %h not taken", test_name, addr);
      end
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      if (!vif.rst_n) begin
        vif.rready = 1'b0;
        return;
      end
      wait_cycles = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = int'(vif.rresp);
          break;
        end
        if (++wait_cycles > 1000) $fatal(1, "%s: no read data for %h", test_name, addr);
      end
      @(negedge vif.clk);
      vif.rready = 1'b0;
    endtask

    // Write and expect the response the specification gives; the monitor also
    // compares it with the model.
    task wr(input int unsigned addr, input int unsigned data, input bit [3:0] strb = 4'hF,
            input int expect_resp = RespOkay);
      int resp;
      axi_write_raw(addr, data, strb, resp);
      if (resp != expect_resp) begin
        fail($sformatf("write %h data %h strobes %b: expected response %0d, seen %0d", addr, data,
                       strb, expect_resp, resp));
      end
    endtask

    task rd(input int unsigned addr, output int unsigned data, input int expect_resp = RespOkay);
      int resp;
      axi_read_raw(addr, data, resp);
      if (resp != expect_resp) begin
        fail($sformatf("read %h: expected response %0d, seen %0d", addr, expect_resp, resp));
      end
    endtask

    // Read and compare with the model under a mask.
    task rd_model(input int unsigned addr, input int unsigned mask = 32'hFFFF_FFFF);
      int unsigned data;
      int resp;
      axi_read_raw(addr, data, resp);
      if ((data & mask) != (read_data_model & mask)) begin
        fail($sformatf("read %h: expected %h, seen %h (mask %h)", addr, read_data_model & mask,
                       data & mask, mask));
      end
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

    // SETTINGS
    task write_grid(grid_t g);
      wr(RegTxList, (g.tx_first & 'hFF) | (g.tx_count & 'hFF) << 8 | (g.tx_stride & 'hFF) << 16);
      wr(RegStart, g.start);
      wr(RegLength, g.length);
      wr(RegT0, g.t0 & 'hFFFFFF);
      wr(RegGridNx, g.nx);
      wr(RegGridNz, g.nz);
      wr(RegPitchM, g.pitch_m);
      wr(RegXOff, g.x_off & 'hFFFFFF);
      wr(RegZ0, g.z0);
      wr(RegDx, g.dx);
      wr(RegDz, g.dz);
      wr(RegAperture, g.aperture);
      wr(RegOutShift, g.out_shift);
      wr(RegFireWidth, g.fire_width);
      wr(RegShotPeriod, g.shot_period);
      wr(RegDcShift, g.dc_shift);
      grid = g;
    endtask

    // Commit while idle; the testbench keeps its copy of the active settings.
    task commit(bit expect_refused = 1'b0);
      int unsigned err;
      wr(RegErr, ErrCommitRefused);
      wr(RegCmd, CmdCommit);
      wait_cycles(2);
      rd(RegErr, err);
      if (((err & ErrCommitRefused) != 0) != expect_refused) begin
        fail($sformatf("commit %s, expected it %s", (err & ErrCommitRefused) ? "refused" : "applied",
                       expect_refused ? "refused" : "applied"));
      end
      if (!expect_refused) active = grid;
      wr(RegErr, ErrCommitRefused);
    endtask

    task set_ctrl(int unsigned value);
      wr(RegCtrl, value);
      ctrl = value;
    endtask

    task arm();
      wr(RegCmd, CmdArm);
    endtask

    // Shortest shot period of the specification
    function longint shot_min(grid_t g);
      longint row;
      longint capture;
      longint prefill;
      row = g.nx > g.pitch_m * (nch - 1) + 1 ? g.nx : g.pitch_m * (nch - 1) + 1;
      capture = longint'(g.start + g.length - 1 + HilbertDelay) * cps + t_cap(cps);
      prefill = d_setup(nch) + g.pitch_m * (nch - 1) + 1;
      return SetupCycles + cps + (capture > prefill ? capture : prefill) + longint'(g.nz - 1) * row +
             g.nx + t_proc_last(nch);
    endfunction

    // A period that no shot of these settings reaches, for frames that are not
    // about timing.
    function int unsigned relaxed_period(grid_t g);
      longint row;
      row = g.nx > g.pitch_m * (nch - 1) + 1 ? g.nx : g.pitch_m * (nch - 1) + 1;
      return int'(SetupCycles + 2 * cps + longint'(g.start + g.length + HilbertDelay) * cps +
                  longint'(g.nz) * row + 2000);
    endfunction

    // External trigger: trig_i high for four cycles.
    task ext_trigger();
      @(negedge vif.clk);
      vif.trig_in = 1'b1;
      repeat (4) @(negedge vif.clk);
      vif.trig_in = 1'b0;
    endtask

    // WAITS
    task wait_frames(longint count, longint limit = 1_000_000);
      wait_frames_total(frames_seen + count, limit);
    endtask

    // Until the stream has ended the given number of frames since reset
    task wait_frames_total(longint target, longint limit = 1_000_000);
      longint deadline;
      deadline = cycle + limit;
      while (frames_seen < target) begin
        @(posedge vif.clk);
        if (cycle > deadline) begin
          fail($sformatf("%0d frames ended on the stream, expected %0d", frames_seen, target));
          return;
        end
      end
    endtask

    task wait_fires(longint count, longint limit = 1_000_000);
      longint target;
      longint deadline;
      target = fires + count;
      deadline = cycle + limit;
      while (fires < target) begin
        @(posedge vif.clk);
        if (cycle > deadline) begin
          fail($sformatf("%0d fires seen of %0d expected", fires - target + count, count));
          return;
        end
      end
    endtask

    // The stream has drained and the engine is idle.
    task drain(longint limit = 400_000);
      int unsigned status;
      longint deadline;
      deadline = cycle + limit;
      forever begin
        rd(RegStatus, status);
        if ((status & (StatusInFrame | StatusPhase)) == 0 && (status & StatusOutEmpty) != 0 &&
            npa_tfm_model_beats_outstanding(model) == 0) break;
        if (cycle > deadline) begin
          fail($sformatf("not idle after %0d cycles: STATUS %h, %0d beats outstanding", limit,
                         status, npa_tfm_model_beats_outstanding(model)));
          break;
        end
        wait_cycles(16);
      end
      npa_tfm_model_settle(model);
    endtask

    // Counters, error and interrupt bits, compared with the model once idle
    task check_quiet_state();
      rd_model(RegCntFrames);
      rd_model(RegCntShots);
      rd_model(RegCntDropped);
      rd_model(RegErr, ErrCommitRefused | ErrArmRefused | ErrOverrange | ErrWdog);
      rd_model(RegIrqStatus, IrqFrameEnd | IrqDrop | IrqCommit | IrqAbortEnd | IrqError);
      rd_model(RegStatus, StatusArmed | StatusInFrame | StatusOutEmpty | 32'hFF_0000);
      rd_model(RegOvrCh);
      if (vif.irq !== 1'(npa_tfm_model_irq(model))) begin
        fail($sformatf("irq_o %b, expected %0d", vif.irq, npa_tfm_model_irq(model)));
      end
    endtask

    task release_reset();
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    // The stream and the pulser go quiet at once, before the next edge.
    task assert_reset();
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.arvalid = 1'b0;
      vif.trig_in = 1'b0;
      #0.1;
      if (vif.img_tvalid !== 1'b0 || vif.fire !== '0) begin
        fail("TVALID or a fire strobe still high after the reset was asserted");
      end
    endtask

    // Reset, then wait for the synchronized reset to end.
    task reset_block(int hold = 4);
      assert_reset();
      repeat (hold) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (3) @(posedge vif.clk);
    endtask

    // Every check of the run, then the verdict line.
    task finish();
      int problems;
      problems = npa_tfm_model_problems(model);
      if (problems != 0) fail($sformatf("%0d faults of the event sequence in the model", problems));
      if (npa_tfm_model_in_frame(model) != 0) fail("a frame that fired never completed");
      if (npa_tfm_model_beats_outstanding(model) != 0) begin
        fail($sformatf("%0d predicted beats never left", npa_tfm_model_beats_outstanding(model)));
      end
      $display("%s: %0d beats checked, %0d with a nonzero pixel, %0d frames, %0d closing beats, %0d fires",
               test_name, beats_seen, beats_lit, frames_seen, closing_seen, fires);
      $display("%s: %0d reads checked against the model, outputs compared in %0d cycles", test_name,
               reads_checked, cycles_compared);
      if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
      else $display("FAIL %s seed %0d, %0d failures", test_name, seed, errors);
      npa_tfm_model_free(model);
      $finish;
    endtask
  endclass

endpackage
