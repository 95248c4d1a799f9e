// Shot sequencer with arm control, setup, fire, record window, watchdog and abort.
`include "npa_assert.svh"

module npa_seq
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned NLAW           = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // SETTINGS AND CONTROL
    input  settings_t         settings_i,
    input  sweep_cfg_t        sweep_i,
    input  logic              trig_ext_en_i,
    input  logic              single_sweep_i,
    input  logic              trig_out_en_i,
    input  logic       [31:0] prf_period_i,
    input  logic       [31:0] wdog_cycles_i,
    input  logic              cmd_arm_i,
    input  logic              cmd_disarm_i,
    input  logic              cmd_abort_i,
    input  logic              cfg_hold_i,
    output logic              boundary_o,

    // TRIGGER AND STROBE
    input  logic             trig_i,
    output logic             trig_o,
    input  logic             strobe_i,
    input  logic [WallW-1:0] wall_i,
    input  logic             ovr_strobe_i,

    // LAW MEMORY AND SEQUENCE TABLE READS
    output logic                           seq_rd_valid_o,
    output logic       [   LawW-1:0]       seq_rd_addr_o,
    input  seq_entry_t                     seq_rd_data_i,
    output logic                           hdr_rd_valid_o,
    output logic       [   LawW-1:0]       hdr_rd_law_o,
    input  logic       [HeaderW-1:0]       hdr_rd_data_i,
    output logic                           txap_rd_valid_o,
    output logic       [   LawW-1:0]       txap_rd_law_o,
    input  logic       [    NCH-1:0][31:0] txap_rd_data_i,

    // SHOT SETUP BROADCAST
    output logic                                 setup_start_o,
    output logic        [MaxNbeam-1:0][LawW-1:0] setup_rx_law_o,
    output logic                                 setup_hdr_valid_o,
    output logic        [   BeamW-1:0]           setup_hdr_beam_o,
    output law_header_t                          setup_hdr_o,
    output logic                                 setup_txap_valid_o,
    output logic                                 setup_txap_tx_o,
    output logic        [   BeamW-1:0]           setup_txap_beam_o,
    output logic        [     NCH-1:0][    31:0] setup_txap_o,
    output logic                                 desc_valid_o,
    output rec_desc_t                            desc_o,

    // FIRE AND SLOTS
    output logic                  fire_o,
    output logic      [WallW-1:0] fire_wall_o,
    output logic                  slot_valid_o,
    output slot_tag_t             slot_tag_o,

    // STATUS AND EVENTS
    output seq_state_e        state_o,
    output logic              armed_o,
    output logic       [15:0] pos_o,
    output logic              ev_overrun_o,
    output logic              ev_shot_o,
    output logic              ev_skip_bank_o,
    output logic              ev_skip_split_o,
    output logic              ev_arm_refused_o,
    output logic              ev_wdog_o,
    output logic              ev_abort_end_o
);

  localparam int unsigned RollR = roll(CLK_PER_SAMPLE);
  localparam int unsigned BankLaws = NLAW / 2;
  localparam int unsigned LocalW = $clog2(BankLaws);
  localparam int unsigned BankBit = LocalW;
  localparam int unsigned PosW = 9;
  localparam int unsigned SetupCntW = $clog2(TSetup + 1);
  localparam int unsigned StrobeCntW = 18;  // strobes from the fire, S + L + R + D_MIN < 2^18
  localparam int unsigned TailW = $clog2(CLK_PER_SAMPLE) + 1;
  localparam int unsigned GapW = 32;
  localparam int unsigned TxLeftW = $clog2(TxWindow);

  localparam logic [SetupCntW-1:0] DecideCnt = SetupCntW'(1 + LawRdLat);
  localparam logic [SetupCntW-1:0] PushCnt = SetupCntW'(TSetup - 1);
  localparam logic [SetupCntW-1:0] LastSetupCnt = SetupCntW'(TSetup);
  localparam logic [TailW-1:0] TailStart = TailW'(NBEAM - 1);
  localparam logic [TxLeftW-1:0] TxLeftStart = TxLeftW'(TxWindow - 1);

  // STATE
  seq_state_e                             state_q;
  seq_state_e                             state_d;
  logic                                   armed_q;
  logic                                   armed_d;
  logic                                   arm_pending_q;
  logic                                   arm_pending_d;
  logic        [      PosW-1:0]           pos_q;
  logic        [      PosW-1:0]           pos_d;
  logic        [ SetupCntW-1:0]           setup_cnt_q;
  logic        [ SetupCntW-1:0]           setup_cnt_d;
  logic        [StrobeCntW-1:0]           strobe_cnt_q;
  logic        [StrobeCntW-1:0]           strobe_cnt_d;
  logic        [StrobeCntW-1:0]           win_first_q;
  logic        [StrobeCntW-1:0]           win_first_d;
  logic        [StrobeCntW-1:0]           win_last_q;
  logic        [StrobeCntW-1:0]           win_last_d;
  logic signed [     NIdxW-1:0]           n_last_q;
  logic signed [     NIdxW-1:0]           n_last_d;
  logic                                   last_seen_q;
  logic                                   last_seen_d;
  logic        [     TailW-1:0]           tail_q;
  logic        [     TailW-1:0]           tail_d;
  logic        [      GapW-1:0]           gap_q;
  logic        [      GapW-1:0]           gap_d;
  logic        [   TxLeftW-1:0]           tx_left_q;  // cycles to the end of the last fire's window
  logic        [   TxLeftW-1:0]           tx_left_d;
  logic                                   tx_hold_q;  // that shot was ended with pulses due
  logic                                   tx_hold_d;

  // SETUP
  logic                                   seq_rd_q;
  logic                                   seq_rd_d;
  logic        [      LawW-1:0]           tx_law_q;
  logic        [      LawW-1:0]           tx_law_d;
  logic        [  MaxNbeam-1:0][LawW-1:0] rx_law_q;
  logic        [  MaxNbeam-1:0][LawW-1:0] rx_law_d;
  logic                                   setup_start_q;
  logic                                   setup_start_d;
  rec_desc_t                              desc_q;
  rec_desc_t                              desc_d;
  logic                                   desc_valid_q;
  logic                                   desc_valid_d;
  logic                                   desc_pushed_q;
  logic                                   desc_pushed_d;

  // FIRE AND MARKERS
  logic                                   fire_q;
  logic                                   fire_d;
  logic        [     WallW-1:0]           fire_wall_q;
  logic        [     WallW-1:0]           fire_wall_d;
  logic                                   abort_mark;
  logic                                   sweep_mark;

  // EVENTS
  logic                                   ev_overrun_d;
  logic                                   ev_shot_d;
  logic                                   ev_skip_bank_d;
  logic                                   ev_skip_split_d;
  logic                                   ev_arm_refused_d;
  logic                                   ev_wdog_d;
  logic                                   ev_abort_end_d;

  logic                                   unused_inputs;
  assign unused_inputs = ^{settings_i.decim, settings_i.env_mode, settings_i.dc_shift,
                           settings_i.norm_shift, settings_i.pulse_width,
                           settings_i.fit_span_log2, sweep_i.table_sel};

  // TRIGGER SOURCES
  logic trig_src;
  logic arm_go;

  npa_seq_trig u_trig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .trig_i       (trig_i),
      .trig_ext_en_i(trig_ext_en_i),
      .prf_period_i (prf_period_i),
      .armed_i      (armed_q),
      .restart_i    (arm_go),
      .trig_o       (trig_src),
      .fire_i       (fire_q),
      .trig_out_en_i(trig_out_en_i),
      .trig_out_o   (trig_o)
  );

  // ENTRY CHECK
  logic [LawW-1:0] entry_tx;
  logic [LawW-1:0] entry_rx;
  logic            entry_split;
  logic            entry_bank_bad;
  logic            entry_last;
  logic [PosW-1:0] pos_next;

  always_comb begin
    entry_tx       = LawW'(seq_rd_data_i.tx_law[BankBit:0]);
    entry_rx       = LawW'(seq_rd_data_i.rx_law[BankBit:0]);
    entry_split    = entry_tx[BankBit] != entry_rx[BankBit];
    entry_bank_bad = !sweep_i.banks[entry_tx[BankBit]] || !sweep_i.banks[entry_rx[BankBit]];
    entry_last     = 10'(pos_q) + 10'd1 >= 10'(sweep_i.seq_len);
    pos_next       = entry_last ? '0 : pos_q + 1'b1;
  end

  // SHOT CONTROL
  logic busy;
  logic idle_like;
  logic cmd_any;
  logic trig_now;
  logic wdog_hit;
  logic abort_now;
  logic accept;
  logic fire_now;
  logic win_strobe;
  logic shot_cut;
  logic tx_wait;
  logic slot_last_next;

  assign busy = state_q == SeqSetup || state_q == SeqWait || state_q == SeqAcquire;
  assign idle_like = state_q == SeqIdle || state_q == SeqHold;
  assign cmd_any = cmd_arm_i || cmd_disarm_i || cmd_abort_i;
  assign arm_go = (cmd_arm_i || arm_pending_q) && idle_like && !tx_wait && !cmd_disarm_i &&
      !cmd_abort_i;
  assign trig_now = armed_q && !cmd_any && !arm_go && trig_src;
  assign wdog_hit = busy && wdog_cycles_i != '0 && !strobe_i && gap_q >= wdog_cycles_i;
  assign abort_now = cmd_abort_i || wdog_hit;
  assign shot_cut = abort_now && state_q == SeqAcquire && !last_seen_q;
  assign tx_wait = tx_hold_q && tx_left_q != '0;

  always_comb begin
    state_d          = state_q;
    armed_d          = armed_q;
    arm_pending_d    = arm_pending_q;
    pos_d            = pos_q;
    setup_cnt_d      = setup_cnt_q;
    strobe_cnt_d     = strobe_cnt_q;
    win_first_d      = win_first_q;
    win_last_d       = win_last_q;
    n_last_d         = n_last_q;
    last_seen_d      = last_seen_q;
    tail_d           = tail_q;
    seq_rd_d         = 1'b0;
    tx_law_d         = tx_law_q;
    rx_law_d         = rx_law_q;
    setup_start_d    = 1'b0;
    desc_d           = desc_q;
    desc_valid_d     = 1'b0;
    desc_pushed_d    = desc_pushed_q || desc_valid_q;
    fire_d           = 1'b0;
    fire_wall_d      = fire_wall_q;
    abort_mark       = 1'b0;
    sweep_mark       = 1'b0;
    ev_overrun_d     = 1'b0;
    ev_shot_d        = 1'b0;
    ev_skip_bank_d   = 1'b0;
    ev_skip_split_d  = 1'b0;
    ev_arm_refused_d = 1'b0;
    ev_wdog_d        = 1'b0;
    ev_abort_end_d   = 1'b0;
    accept           = 1'b0;
    fire_now         = 1'b0;
    win_strobe       = 1'b0;

    // Arm and disarm
    if (cmd_abort_i || cmd_disarm_i) begin
      armed_d       = 1'b0;
      arm_pending_d = 1'b0;
    end else if (arm_go) begin
      arm_pending_d = 1'b0;
      if (sweep_i.seq_len == '0) begin
        ev_arm_refused_d = 1'b1;
      end else begin
        armed_d = 1'b1;
        pos_d   = '0;
      end
    end else if (cmd_arm_i) begin
      arm_pending_d = 1'b1;
    end

    if (abort_now) begin
      // Abort or watchdog
      if (busy && (desc_pushed_q || desc_valid_q) && !last_seen_q) begin
        abort_mark = 1'b1;
      end
      ev_wdog_d      = wdog_hit;
      armed_d        = 1'b0;
      arm_pending_d  = 1'b0;
      desc_pushed_d  = 1'b0;
      state_d        = SeqIdle;
      ev_abort_end_d = 1'b1;
    end else begin
      case (state_q)
        SeqIdle: begin
          // An armed sweep that a swap left without entries stops.
          if (armed_q && !arm_go && sweep_i.seq_len == '0) begin
            armed_d = 1'b0;
          end else if (trig_now) begin
            if (cfg_hold_i) begin
              state_d = SeqHold;
            end else begin
              accept = 1'b1;
            end
          end
        end

        SeqHold: begin
          if (cmd_disarm_i) begin
            state_d = SeqIdle;
          end else if (sweep_i.seq_len == '0) begin
            // A swap that left the sweep without entries drops the held trigger.
            armed_d = 1'b0;
            state_d = SeqIdle;
          end else begin
            ev_overrun_d = trig_now;
            accept       = !cfg_hold_i;
          end
        end

        SeqSetup: begin
          ev_overrun_d = trig_now;
          setup_cnt_d  = setup_cnt_q + 1'b1;
          if (setup_cnt_q == DecideCnt) begin
            pos_d = pos_next;
            if (entry_last && single_sweep_i) begin
              armed_d = 1'b0;
            end
            if (entry_split || entry_bank_bad) begin
              ev_skip_split_d = entry_split;
              ev_skip_bank_d  = entry_bank_bad;
              sweep_mark      = entry_last;
              state_d         = SeqIdle;
            end else begin
              setup_start_d = 1'b1;
              tx_law_d      = entry_tx;
              for (int b = 0; b < MaxNbeam; b++) begin
                rx_law_d[b] = '0;
                if (b < NBEAM) begin
                  rx_law_d[b] = LawW'({
                    entry_rx[BankBit], LocalW'(entry_rx[LocalW-1:0] + LocalW'(b))
                  });
                end
              end
              desc_d.law        = rx_law_d;
              desc_d.entry      = 16'(pos_q);
              desc_d.sweep_last = entry_last;
            end
          end
          if (setup_cnt_q == PushCnt) begin
            desc_valid_d = 1'b1;
          end
          if (setup_cnt_q == LastSetupCnt) begin
            state_d = SeqWait;
          end
        end

        SeqWait: begin
          ev_overrun_d = trig_now;
          if (strobe_i) begin
            fire_now     = 1'b1;
            fire_d       = 1'b1;
            fire_wall_d  = wall_i;
            ev_shot_d    = 1'b1;
            strobe_cnt_d = StrobeCntW'(1);
            last_seen_d  = 1'b0;
            state_d      = SeqAcquire;
          end
        end

        SeqAcquire: begin
          ev_overrun_d = trig_now;
          if (strobe_i && !last_seen_q) begin
            strobe_cnt_d = strobe_cnt_q + 1'b1;
            win_strobe   = strobe_cnt_q >= win_first_q;
            if (strobe_cnt_q == win_last_q) begin
              last_seen_d = 1'b1;
              tail_d      = TailStart;
              if (NBEAM == 1) begin
                state_d = SeqIdle;
              end
            end
          end
          // Strobes that came early can leave samples queued for their slots, and the shot ends
          // only with its last slot, so the next setup never meets them.
          if (last_seen_q) begin
            if (tail_q > TailW'(1)) begin
              tail_d = tail_q - 1'b1;
            end else if (slot_last_next) begin
              state_d = SeqIdle;
            end
          end
        end

        default: state_d = SeqIdle;
      endcase
    end

    // Trigger accepted
    if (accept) begin
      state_d = SeqSetup;
      setup_cnt_d = SetupCntW'(1);
      seq_rd_d = 1'b1;
      desc_pushed_d = 1'b0;
      last_seen_d = 1'b0;
      win_first_d = StrobeCntW'(settings_i.start_delay) + StrobeCntW'(DMin) - StrobeCntW'(RollR);
      win_last_d    = StrobeCntW'(settings_i.start_delay) + StrobeCntW'(settings_i.rec_len) +
          StrobeCntW'(RollR + DMin - 1);
      n_last_d = NIdxW'(settings_i.rec_len) + NIdxW'(RollR - 1);
      desc_d = '0;
    end
  end

  // SETUP FETCH
  npa_seq_fetch #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (setup_start_d),
      .abort_i           (abort_now),
      .tx_law_i          (tx_law_q),
      .rx_law_i          (rx_law_q),
      .hdr_rd_valid_o    (hdr_rd_valid_o),
      .hdr_rd_law_o      (hdr_rd_law_o),
      .hdr_rd_data_i     (hdr_rd_data_i),
      .txap_rd_valid_o   (txap_rd_valid_o),
      .txap_rd_law_o     (txap_rd_law_o),
      .txap_rd_data_i    (txap_rd_data_i),
      .setup_hdr_valid_o (setup_hdr_valid_o),
      .setup_hdr_beam_o  (setup_hdr_beam_o),
      .setup_hdr_o       (setup_hdr_o),
      .setup_txap_valid_o(setup_txap_valid_o),
      .setup_txap_tx_o   (setup_txap_tx_o),
      .setup_txap_beam_o (setup_txap_beam_o),
      .setup_txap_o      (setup_txap_o)
  );

  // SLOT ISSUE
  npa_seq_slot #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM         (NBEAM)
  ) u_slot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fire_i      (fire_now),
      .win_strobe_i(win_strobe),
      .last_seen_i (last_seen_q),
      .n_last_i    (n_last_q),
      .abort_i     (abort_now),
      .abort_mark_i(abort_mark),
      .sweep_mark_i(sweep_mark),
      .ovr_strobe_i(ovr_strobe_i),
      .slot_valid_o(slot_valid_o),
      .slot_tag_o  (slot_tag_o),
      .last_next_o (slot_last_next)
  );

  // PULSE WINDOW OF THE LAST FIRE
  // An arm after a shot that an abort or the watchdog ended waits until the shot's pulse window
  // has closed. npa_tx keeps rows only for shots at least a busy time apart, and a shot fired
  // sooner could take the row of one whose pulses are still due.
  always_comb begin
    tx_left_d = tx_left_q;
    tx_hold_d = tx_hold_q;
    if (fire_now) begin
      tx_left_d = TxLeftStart;
    end else if (tx_left_q != '0) begin
      tx_left_d = tx_left_q - 1'b1;
    end
    if (shot_cut) begin
      tx_hold_d = 1'b1;
    end else if (tx_left_q == '0) begin
      tx_hold_d = 1'b0;
    end
  end

  // WATCHDOG GAP
  always_comb begin
    gap_d = gap_q;
    if (strobe_i) begin
      gap_d = '0;
    end else if (gap_q != '1) begin
      gap_d = gap_q + 1'b1;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= SeqIdle;
      armed_q          <= 1'b0;
      arm_pending_q    <= 1'b0;
      pos_q            <= '0;
      setup_cnt_q      <= '0;
      strobe_cnt_q     <= '0;
      win_first_q      <= '0;
      win_last_q       <= '0;
      n_last_q         <= '0;
      last_seen_q      <= 1'b0;
      tail_q           <= '0;
      gap_q            <= '0;
      tx_left_q        <= '0;
      tx_hold_q        <= 1'b0;
      seq_rd_q         <= 1'b0;
      tx_law_q         <= '0;
      rx_law_q         <= '0;
      setup_start_q    <= 1'b0;
      desc_q           <= '0;
      desc_valid_q     <= 1'b0;
      desc_pushed_q    <= 1'b0;
      fire_q           <= 1'b0;
      fire_wall_q      <= '0;
      ev_overrun_o     <= 1'b0;
      ev_shot_o        <= 1'b0;
      ev_skip_bank_o   <= 1'b0;
      ev_skip_split_o  <= 1'b0;
      ev_arm_refused_o <= 1'b0;
      ev_wdog_o        <= 1'b0;
      ev_abort_end_o   <= 1'b0;
    end else begin
      state_q          <= state_d;
      armed_q          <= armed_d;
      arm_pending_q    <= arm_pending_d;
      pos_q            <= pos_d;
      setup_cnt_q      <= setup_cnt_d;
      strobe_cnt_q     <= strobe_cnt_d;
      win_first_q      <= win_first_d;
      win_last_q       <= win_last_d;
      n_last_q         <= n_last_d;
      last_seen_q      <= last_seen_d;
      tail_q           <= tail_d;
      gap_q            <= gap_d;
      tx_left_q        <= tx_left_d;
      tx_hold_q        <= tx_hold_d;
      seq_rd_q         <= seq_rd_d;
      tx_law_q         <= tx_law_d;
      rx_law_q         <= rx_law_d;
      setup_start_q    <= setup_start_d;
      desc_q           <= desc_d;
      desc_valid_q     <= desc_valid_d;
      desc_pushed_q    <= desc_pushed_d;
      fire_q           <= fire_d;
      fire_wall_q      <= fire_wall_d;
      ev_overrun_o     <= ev_overrun_d;
      ev_shot_o        <= ev_shot_d;
      ev_skip_bank_o   <= ev_skip_bank_d;
      ev_skip_split_o  <= ev_skip_split_d;
      ev_arm_refused_o <= ev_arm_refused_d;
      ev_wdog_o        <= ev_wdog_d;
      ev_abort_end_o   <= ev_abort_end_d;

      // Gate settings of each beam arrive with its header
      if (setup_hdr_valid_o) begin
        desc_q.gate[setup_hdr_beam_o] <= setup_hdr_o.gate;
      end
    end
  end

  // OUTPUTS
  assign boundary_o     = idle_like && (pos_q == '0 || !armed_q);
  assign seq_rd_valid_o = seq_rd_q;
  assign seq_rd_addr_o  = LawW'(pos_q);
  assign setup_start_o  = setup_start_q;
  assign setup_rx_law_o = rx_law_q;
  assign desc_valid_o   = desc_valid_q;
  assign desc_o         = desc_q;
  assign fire_o         = fire_q;
  assign fire_wall_o    = fire_wall_q;
  assign state_o        = state_q;
  assign armed_o        = armed_q;
  assign pos_o          = 16'(pos_q);

  // ASSERTIONS
  logic [     15:0] push_gap_q;
  logic [TxLeftW:0] fire_age_q;  // cycles since the last fire, saturating
  logic             fire_cut_q;  // that shot was ended before its last strobe

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_gap_q <= '1;
    end else if (desc_valid_q) begin
      push_gap_q <= '0;
    end else if (push_gap_q != '1) begin
      push_gap_q <= push_gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_age_q <= '1;
      fire_cut_q <= 1'b0;
    end else begin
      if (fire_now) begin
        fire_age_q <= (TxLeftW + 1)'(1);
      end else if (fire_age_q != '1) begin
        fire_age_q <= fire_age_q + 1'b1;
      end
      if (fire_now) begin
        fire_cut_q <= 1'b0;
      end else if (shot_cut) begin
        fire_cut_q <= 1'b1;
      end
    end
  end

  `NPA_ASSERT_INIT(nbeam_param_a, NBEAM >= 1 && NBEAM <= CLK_PER_SAMPLE && NBEAM <= MaxNbeam)
  `NPA_ASSERT_INIT(setup_budget_a, 32'(DecideCnt) + 2 + MaxNbeam + LawRdLat < TSetup)
  `NPA_ASSERT_INIT(nlaw_param_a, NLAW >= 32 && NLAW <= 256)
  `NPA_ASSERT_INIT(lat_param_a, LawRdLat >= 2)
  `NPA_ASSERT_INIT(window_width_a, 65535 + RecLenMax + RollR + DMin < (1 << StrobeCntW))
  // Two pushes a setup apart leave the downstream queues of two entries room for the second.
  `NPA_ASSERT(desc_gap_a, desc_valid_o |-> push_gap_q >= 16'(TSetup))
  `NPA_ASSERT(hold_armed_a, state_q == SeqHold |-> armed_q && pos_q == '0)
  `NPA_ASSERT(setup_start_in_setup_a, setup_start_o |-> state_q == SeqSetup)
  `NPA_ASSERT(fire_after_setup_a, fire_o |-> state_q == SeqAcquire)
  `NPA_ASSERT(pos_range_a, armed_q |-> 32'(pos_q) < NLAW)
  `NPA_ASSERT(desc_in_setup_a, desc_valid_o |-> state_q == SeqSetup)
  `NPA_ASSERT(window_start_a, accept |-> 32'(settings_i.start_delay) >= RollR)
  `NPA_ASSERT(fire_after_cut_a, fire_now |-> !fire_cut_q || 32'(fire_age_q) >= TxWindow)
  `NPA_ASSERT_KNOWN(state_known_a, state_q)
  `NPA_ASSERT_KNOWN(fire_known_a, fire_o)
  `NPA_COVER(overrun_c, ev_overrun_o)
  `NPA_COVER(hold_c, state_q == SeqHold)
  `NPA_COVER(skip_c, ev_skip_bank_o || ev_skip_split_o)
  `NPA_COVER(wdog_c, ev_wdog_o)
  `NPA_COVER(arm_wait_c, cmd_arm_i && idle_like && tx_wait && !cmd_disarm_i && !cmd_abort_i)
  `NPA_COVER(arm_after_wait_c, arm_go && tx_hold_q)

endmodule
