// Testbench classes: error log, law images and the stream scoreboards.
package npa_tb_pkg;
  import npa_pkg::*;
  import npa_model_dpi_pkg::*;

  // SPECIFICATION NUMBERS
  localparam int TrigOutLen = 16;
  localparam int KnotDelayOne = 64;  // one sample in the knot delay field
  localparam int ClosingCountMask = 16'hFFFF;
  localparam int HilbertWordsMax = 32;

  // Hilbert coefficient count N_H: 64 / CPS rounded up to a power of two.
  function automatic int spec_hilbert_count(int cps);
    int count;
    count = 8;
    while (count * cps < 64) count *= 2;
    return count;
  endfunction

  // Filter roll R, which is also START_MIN.
  function automatic int spec_roll(int cps);
    return 31 + 2 * spec_hilbert_count(cps);
  endfunction

  // Reset values of q_1, q_3 .. from the table of the interface specification.
  function automatic int spec_hilbert_default(int count, int k);
    int q8 [ 8];
    int q16[16];
    int q32[32];
    q8 = '{20688, 6450, 3377, 1952, 1128, 618, 305, 138};
    q16 = '{20805, 6788, 3902, 2612, 1861, 1362, 1006, 741, 540, 386, 269, 182, 118, 72, 40, 25};
    q32 = '{
        20847,
        6912,
        4104,
        2885,
        2197,
        1750,
        1434,
        1196,
        1011,
        861,
        737,
        633,
        544,
        468,
        402,
        345,
        294,
        251,
        212,
        179,
        150,
        124,
        102,
        83,
        67,
        54,
        42,
        32,
        24,
        18,
        13,
        15
    };
    if (k < 0 || k >= count) return 0;
    case (count)
      8: return q8[k];
      16: return q16[k];
      default: return q32[k];
    endcase
  endfunction

  typedef enum int {
    RecWhole,
    RecTrunc,
    RecAbort,
    RecLost
  } rec_outcome_e;

  // ERROR LOG
  class npa_log;
    static int errors = 0;
    static int error_limit = 40;

    static function void error(string msg);
      errors++;
      $error("[tb] %s", msg);
      if (errors >= error_limit) begin
        $fatal(1, "[tb] stopping after %0d errors", errors);
      end
    endfunction

    static function void info(string msg);
      $display("[tb] %s", msg);
    endfunction
  endclass

  // LAW IMAGE
  // Integer receive delays only: every knot has s = c = 0, and P_1..P_7 are out of reach.
  class npa_law;
    int delay[MaxNch];
    int tx_delay[MaxNch];
    bit tx_en[MaxNch];
    int apod[MaxNch];
    int knot_pos[KnotN];
    bit aperture_en;
    int aperture_center;
    int aperture_half;
    int aperture_growth;
    int aperture_max;
    int aperture_taper;
    int growth_start;  // n_g, signed record samples
    bit normalize;
    int gate_start[Ngate];
    int gate_len[Ngate];
    int gate_thr[Ngate];
    bit gate_en[Ngate];
    bit gate_follow[Ngate];
    bit junk_knots;  // fill knots 1..7 with values that must never load
    int echo_n;  // record sample that carries this law's echo, -1 for none
    int echo_amp;  // ADC units

    function new();
      foreach (delay[i]) begin
        delay[i] = 0;
        tx_delay[i] = 0;
        tx_en[i] = 1'b0;
        apod[i] = 0;
      end
      knot_pos[0] = 0;
      for (int k = 1; k < KnotN; k++) knot_pos[k] = 16'hFFFF;
      aperture_en = 1'b0;
      aperture_center = 0;
      aperture_half = 0;
      aperture_growth = 0;
      aperture_max = 0;
      aperture_taper = 0;
      growth_start = 0;
      normalize = 1'b0;
      foreach (gate_start[g]) begin
        gate_start[g] = 0;
        gate_len[g] = 0;
        gate_thr[g] = 0;
        gate_en[g] = 1'b0;
        gate_follow[g] = 1'b0;
      end
      junk_knots = 1'b0;
      echo_n = -1;
      echo_amp = 0;
    endfunction

    function bit [63:0] knot_word(int k, int ch);
      bit [63:0] word;
      if (k == 0) begin
        word = 64'(delay[ch] * KnotDelayOne);
      end else if (junk_knots) begin
        word = {$urandom(), $urandom()};
      end else begin
        word = 64'(delay[ch] * KnotDelayOne);
      end
      return word;
    endfunction

    function bit [31:0] txap_word(int ch);
      return {6'd0, apod[ch][9:0], 3'd0, tx_en[ch], tx_delay[ch][11:0]};
    endfunction

    function bit [31:0] header_word(int w);
      bit [31:0] word;
      word = '0;
      case (w)
        0, 1, 2, 3: word = {knot_pos[2*w+1][15:0], knot_pos[2*w][15:0]};
        4:
        word = {aperture_en, aperture_taper[2:0], aperture_half[11:0], 4'd0, aperture_center[11:0]};
        5: word = {12'd0, aperture_growth[19:0]};
        6: word = {20'd0, aperture_max[11:0]};
        7: word = {normalize, 14'd0, growth_start[16:0]};
        default: begin
          if (w[0] == 1'b0) begin
            word = {gate_len[(w-8)/2][15:0], gate_start[(w-8)/2][15:0]};
          end else begin
            word = {14'd0, gate_follow[(w-8)/2], gate_en[(w-8)/2], gate_thr[(w-8)/2][15:0]};
          end
        end
      endcase
      return word;
    endfunction
  endclass

  // RECEIVE LAW GENERATOR
  // Steered and focused integer delays. The arrays are filled in post_randomize
  // because the solver should only see the scalar shape of the law.
  class npa_law_gen;
    rand int base;
    rand int steer;  // 1/16 sample per element
    rand int focus;  // 1/256 sample per element squared
    rand int apod_kind;
    rand int echo_frac;  // echo sample as a fraction of the record, percent
    int nch;
    int max_delay;
    int rec_len;
    int echo_min;
    npa_law law;

    constraint c_base {base inside {[0 : max_delay]};}
    constraint c_steer {steer inside {[-20 : 20]};}
    constraint c_focus {focus inside {[-8 : 8]};}
    constraint c_apod {apod_kind inside {[0 : 3]};}
    constraint c_echo {echo_frac inside {[10 : 80]};}

    function new(int nch, int max_delay, int rec_len, int echo_min);
      this.nch = nch;
      this.max_delay = max_delay;
      this.rec_len = rec_len;
      this.echo_min = echo_min;
    endfunction

    function void post_randomize();
      int centre;
      int value;
      law = new();
      centre = nch / 2;
      for (int ch = 0; ch < nch; ch++) begin
        value = base + (steer * (ch - centre)) / 16 + (focus * (ch - centre) * (ch - centre)) / 256;
        if (value < 0) value = 0;
        if (value > max_delay) value = max_delay;
        law.delay[ch] = value;
        case (apod_kind)
          0: law.apod[ch] = 1023;
          1: law.apod[ch] = 200 + (ch * 823) / (nch > 1 ? nch - 1 : 1);
          2: law.apod[ch] = (ch % 3 == 0) ? 0 : 512 + $urandom_range(0, 511);
          default: law.apod[ch] = $urandom_range(0, 1023);
        endcase
      end
      law.echo_n = echo_min + ((rec_len - echo_min - 16) * echo_frac) / 100;
      if (law.echo_n < echo_min) law.echo_n = echo_min;
    endfunction
  endclass

  // RECORD STREAM SCOREBOARD
  class npa_rec_beam;
    bit in_rec;
    bit [LawW-1:0] law;
    bit [63:0] data[$];
    bit [15:0] user[$];
    int seq;  // expected records of this beam taken from the model
    int closings;

    function new();
      in_rec = 1'b0;
      law = '0;
      seq = 0;
      closings = 0;
    endfunction
  endclass

  class npa_rec_sb;
    chandle model;
    int nbeam;
    npa_rec_beam beam_state[MaxNbeam];
    bit [63:0] exp_data[$];
    bit [15:0] exp_user[$];
    int outcome[int];  // beam * 2^20 + sequence index
    bit closing_trunc[int];  // tdata TRUNC of the closing beat, same key
    int records;
    int whole;
    int truncated;
    int aborted;
    int aborted_trunc;  // aborted records that also dropped data beats
    int lost_reported;
    int trunc_flags;  // closing beats with TRUNC, as CNT_TRUNC counts them
    int data_beats;
    int nonzero_beats;
    int mismatches;

    function new(chandle model, int nbeam);
      this.model = model;
      this.nbeam = nbeam;
      foreach (beam_state[b]) beam_state[b] = new();
      clear_counts();
    endfunction

    function void clear_counts();
      nonzero_beats = 0;
      records = 0;
      whole = 0;
      truncated = 0;
      aborted = 0;
      aborted_trunc = 0;
      lost_reported = 0;
      trunc_flags = 0;
      data_beats = 0;
      mismatches = 0;
    endfunction

    // Beats in flight are gone after a reset, and so are the model's queues.
    function void dut_reset();
      foreach (beam_state[b]) begin
        beam_state[b].in_rec = 1'b0;
        beam_state[b].data.delete();
        beam_state[b].user.delete();
      end
    endfunction

    function bit pop_expected(int beam);
      longint td;
      int tu;
      int tl;
      exp_data.delete();
      exp_user.delete();
      while (npa_model_rec_pop(
          model, beam, td, tu, tl
      ) != 0) begin
        exp_data.push_back(td);
        exp_user.push_back(tu[15:0]);
        if (tl != 0) return 1'b1;
      end
      if (exp_data.size() != 0) begin
        npa_log::error($sformatf(
                       "rec beam %0d: the model gave a record without a closing beat", beam));
      end
      return 1'b0;
    endfunction

    function void beat(bit [63:0] data, bit [15:0] user, bit last, longint cycle);
      int beam;
      npa_rec_beam st;
      beam = int'(user[12:10]);
      if (user[15:13] != 3'd0) begin
        npa_log::error($sformatf("rec cycle %0d: tuser 15:13 not zero (tuser %h)", cycle, user));
      end
      if (beam >= nbeam) begin
        npa_log::error($sformatf(
                       "rec cycle %0d: BEAM %0d out of range (tuser %h)", cycle, beam, user));
        return;
      end
      st = beam_state[beam];
      if (!st.in_rec) begin
        if (!user[8]) begin
          npa_log::error($sformatf(
                         "rec cycle %0d beam %0d: beat without START after a closing beat (tuser %h)",
                         cycle,
                         beam,
                         user
                         ));
        end
        st.in_rec = 1'b1;
        st.law = user[7:0];
        st.data.delete();
        st.user.delete();
      end else if (user[8]) begin
        npa_log::error($sformatf("rec cycle %0d beam %0d: START inside a record", cycle, beam));
      end
      if (user[7:0] != st.law) begin
        npa_log::error($sformatf(
                       "rec cycle %0d beam %0d: LAW changed from %0d to %0d in a record",
                       cycle,
                       beam,
                       st.law,
                       user[7:0]
                       ));
      end
      if (!last) begin
        if (user[9]) begin
          npa_log::error($sformatf("rec cycle %0d beam %0d: TRUNC on a data beat", cycle, beam));
        end
        st.data.push_back(data);
        st.user.push_back(user);
        data_beats++;
        if (data != 0) nonzero_beats++;
      end else begin
        st.in_rec = 1'b0;
        close(beam, data, user, cycle);
      end
    endfunction

    function void close(int beam, bit [63:0] closing, bit [15:0] user, longint cycle);
      npa_rec_beam st;
      int lost;
      bit trunc;
      bit abort;
      int count;
      int ndata;
      int nexp;
      int bad;
      bit [63:0] exp_closing;
      bit [15:0] exp_closing_user;
      st = beam_state[beam];
      lost = int'(closing[31:16]);
      trunc = closing[32];
      abort = closing[33];
      count = int'(closing[15:0]);
      ndata = st.data.size();
      records++;
      st.closings++;
      if (closing[47:36] != '0) begin
        npa_log::error(
            $sformatf(
            "rec cycle %0d beam %0d: closing bits 47:36 not zero (%h)", cycle, beam, closing));
      end
      if (user[9] != (trunc | abort)) begin
        npa_log::error($sformatf(
                       "rec cycle %0d beam %0d: tuser TRUNC %0d but closing TRUNC %0d ABORT %0d",
                       cycle,
                       beam,
                       user[9],
                       trunc,
                       abort
                       ));
      end
      if (trunc) trunc_flags++;
      lost_reported += lost;

      // SKIP LOST RECORDS
      for (int i = 0; i < lost; i++) begin
        if (!pop_expected(beam)) begin
          npa_log::error($sformatf(
                         "rec cycle %0d beam %0d: LOST %0d but the model has only %0d earlier records",
                         cycle,
                         beam,
                         lost,
                         i
                         ));
          break;
        end
        outcome[beam*(1<<20)+st.seq] = RecLost;
        st.seq++;
      end

      // MATCH THE RECORD
      if (!pop_expected(beam)) begin
        npa_log::error($sformatf(
                       "rec cycle %0d beam %0d: record (LAW %0d, ENTRY %0d, %0d data beats) that the model does not expect",
                       cycle,
                       beam,
                       st.law,
                       closing[63:48],
                       ndata
                       ));
        return;
      end
      closing_trunc[beam*(1<<20)+st.seq] = trunc;
      nexp = exp_data.size() - 1;
      exp_closing = exp_data[nexp];
      exp_closing_user = exp_user[nexp];
      bad = 0;

      if (st.law != exp_closing_user[7:0]) begin
        report(beam, cycle, "LAW", exp_closing_user[7:0], st.law);
        bad++;
      end
      if (closing[63:48] != exp_closing[63:48]) begin
        report(beam, cycle, "ENTRY", exp_closing[63:48], closing[63:48]);
        bad++;
      end

      if (abort) begin
        aborted++;
        if (trunc) aborted_trunc++;
        outcome[beam*(1<<20)+st.seq] = RecAbort;
        if (!exp_closing[33]) begin
          report(beam, cycle, "ABORT of a record that the model completes", 0, 1);
          bad++;
        end
        // Beats dropped at a full FIFO also set TRUNC, and the model has no FIFO.
        if (trunc ? ndata > nexp : ndata != nexp) begin
          report(beam, cycle, "data beats of an aborted record", nexp, ndata);
          bad++;
        end
        if (!trunc && count != int'(exp_closing[15:0])) begin
          report(beam, cycle, "COUNT of an aborted record", exp_closing[15:0], count);
          bad++;
        end
        if (closing[35:34] != 2'b00) begin
          report(beam, cycle, "OVR and CLAMP of an aborted record", 0, closing[35:34]);
          bad++;
        end
      end else if (trunc) begin
        truncated++;
        outcome[beam*(1<<20)+st.seq] = RecTrunc;
        if (ndata >= nexp) begin
          report(beam, cycle, "data beats of a truncated record", nexp, ndata);
          bad++;
        end
        if (count != 4 * ndata) begin
          report(beam, cycle, "COUNT of a truncated record", 4 * ndata, count);
          bad++;
        end
        if (closing[35:34] != exp_closing[35:34] || exp_closing[33]) begin
          report(beam, cycle, "closing flags 35:33", exp_closing[35:33], closing[35:33]);
          bad++;
        end
      end else begin
        whole++;
        outcome[beam*(1<<20)+st.seq] = RecWhole;
        if (ndata != nexp) begin
          report(beam, cycle, "data beats", nexp, ndata);
          bad++;
        end
        if ({closing[63:32], closing[15:0]} != {exp_closing[63:32], exp_closing[15:0]}) begin
          report(beam, cycle, "closing beat (LOST masked)", exp_closing, closing);
          bad++;
        end
        if (user != exp_closing_user) begin
          report(beam, cycle, "closing tuser", exp_closing_user, user);
          bad++;
        end
      end
      if (exp_closing[31:16] != 0) begin
        npa_log::error(
            $sformatf(
            "rec beam %0d: the model gave LOST %0d in a whole record", beam, exp_closing[31:16]));
      end

      // COMPARE DELIVERED DATA BEATS
      // The content of an aborted record is not specified, only its framing.
      for (int j = 0; j < ndata && j < nexp; j++) begin
        if ((!abort && st.data[j] != exp_data[j]) || st.user[j] != exp_user[j]) begin
          if (bad < 4) begin
            npa_log::error($sformatf(
                           "rec cycle %0d beam %0d LAW %0d ENTRY %0d beat %0d: expected %h tuser %h, seen %h tuser %h",
                           cycle,
                           beam,
                           st.law,
                           exp_closing[63:48],
                           j,
                           exp_data[j],
                           exp_user[j],
                           st.data[j],
                           st.user[j]
                           ));
          end
          bad++;
        end
      end
      if (bad != 0) begin
        mismatches++;
        npa_log::info(
            $sformatf(
            "rec beam %0d LAW %0d ENTRY %0d: %0d mismatches", beam, st.law, exp_closing[63:48], bad
            ));
      end
      st.seq++;
    endfunction

    function void report(int beam, longint cycle, string what, bit [63:0] expected,
                         bit [63:0] seen);
      npa_log::error(
          $sformatf(
          "rec cycle %0d beam %0d: %s expected %0h, seen %0h", cycle, beam, what, expected, seen));
    endfunction

    // Records the model still holds at the end were lost without a later
    // closing beat of their beam to report them.
    function int leftover();
      int count;
      count = 0;
      for (int b = 0; b < nbeam; b++) begin
        if (beam_state[b].in_rec) begin
          npa_log::error($sformatf(
                         "rec beam %0d: record open at the end (%0d data beats, no closing beat)",
                         b,
                         beam_state[b].data.size()
                         ));
        end
        while (pop_expected(
            b
        )) begin
          outcome[b*(1<<20)+beam_state[b].seq] = RecLost;
          beam_state[b].seq++;
          count++;
        end
      end
      return count;
    endfunction
  endclass

  // GATE STREAM SCOREBOARD
  class npa_gate_result;
    bit [63:0] data[GateBeats];
    bit [15:0] user[GateBeats];
  endclass

  class npa_gate_beam;
    bit [63:0] data[$];
    bit [15:0] user[$];
    npa_gate_result expected[$];
    int seq;

    function new();
      seq = 0;
    endfunction
  endclass

  class npa_gate_sb;
    chandle model;
    int nbeam;
    npa_gate_beam beam_state[MaxNbeam];
    int trunc_seen[int];  // beam * 2^20 + sequence index
    int results;
    int skipped;
    int mismatches;
    int crossed;  // results whose gate A crossed its threshold

    function new(chandle model, int nbeam);
      this.model = model;
      this.nbeam = nbeam;
      foreach (beam_state[b]) beam_state[b] = new();
      clear_counts();
    endfunction

    function void clear_counts();
      crossed = 0;
      results = 0;
      skipped = 0;
      mismatches = 0;
    endfunction

    function void dut_reset();
      foreach (beam_state[b]) begin
        beam_state[b].data.delete();
        beam_state[b].user.delete();
        beam_state[b].expected.delete();
      end
    endfunction

    function void pull(int beam);
      npa_gate_result r;
      longint td;
      int tu;
      int tl;
      int k;
      k = 0;
      r = new();
      while (npa_model_gate_pop(
          model, beam, td, tu, tl
      ) != 0) begin
        if (k >= GateBeats) begin
          npa_log::error($sformatf(
                         "gate beam %0d: the model gave a result longer than 8 beats", beam));
          k = 0;
          r = new();
        end
        r.data[k] = td;
        r.user[k] = tu[15:0];
        if ((tl != 0) != (k == GateBeats - 1)) begin
          npa_log::error($sformatf("gate beam %0d: the model gave tlast on beat %0d", beam, k));
        end
        k++;
        if (k == GateBeats) begin
          beam_state[beam].expected.push_back(r);
          r = new();
          k = 0;
        end
      end
      if (k != 0) begin
        npa_log::error($sformatf(
                       "gate beam %0d: the model gave a partial result of %0d beats", beam, k));
      end
    endfunction

    function void beat(bit [63:0] data, bit [15:0] user, bit last, longint cycle);
      int beam;
      int k;
      npa_gate_beam st;
      beam = int'(user[12:10]);
      if (user[15:13] != 3'd0) begin
        npa_log::error($sformatf("gate cycle %0d: tuser 15:13 not zero (tuser %h)", cycle, user));
      end
      if (beam >= nbeam) begin
        npa_log::error($sformatf("gate cycle %0d: BEAM %0d out of range", cycle, beam));
        return;
      end
      st = beam_state[beam];
      k  = st.data.size();
      if (user[8] != (k == 0)) begin
        npa_log::error($sformatf(
                       "gate cycle %0d beam %0d: START %0d on beat %0d", cycle, beam, user[8], k));
      end
      if (last != (k == GateBeats - 1)) begin
        npa_log::error($sformatf(
                       "gate cycle %0d beam %0d: tlast %0d on beat %0d", cycle, beam, last, k));
      end
      if (k != 0 && (user[9] != st.user[0][9] || user[7:0] != st.user[0][7:0])) begin
        npa_log::error($sformatf(
                       "gate cycle %0d beam %0d: tuser %h on beat %0d differs from beat 0 (%h)",
                       cycle,
                       beam,
                       user,
                       k,
                       st.user[0]
                       ));
      end
      st.data.push_back(data);
      st.user.push_back(user);
      if (last || st.data.size() == GateBeats) begin
        if (st.data.size() == GateBeats) resolve(beam, cycle);
        st.data.delete();
        st.user.delete();
      end
    endfunction

    function void resolve(int beam, longint cycle);
      npa_gate_beam st;
      npa_gate_result exp;
      int match;
      int bad;
      bit [63:0] mask0;
      st = beam_state[beam];
      pull(beam);
      results++;
      if (st.data[1][57]) crossed++;
      match = -1;
      foreach (st.expected[i]) begin
        if (st.expected[i].data[0][31:16] == st.data[0][31:16] &&
            st.expected[i].data[0][7:0] == st.data[0][7:0]) begin
          match = i;
          break;
        end
      end
      if (match < 0) begin
        npa_log::error($sformatf(
                       "gate cycle %0d beam %0d: result (LAW %0d, ENTRY %0d) that the model does not expect (%0d pending)",
                       cycle,
                       beam,
                       st.data[0][7:0],
                       st.data[0][31:16],
                       st.expected.size()
                       ));
        return;
      end
      for (int i = 0; i < match; i++) begin
        void'(st.expected.pop_front());
        skipped++;
        st.seq++;
      end
      exp = st.expected.pop_front();

      // TRUNC follows the record stream, which the model does not see, so it is checked apart.
      mask0 = ~(64'h1 << 32);
      trunc_seen[beam*(1<<20)+st.seq] = st.data[0][32];
      if ((st.data[0][32] | st.data[0][33]) != st.user[0][9]) begin
        npa_log::error($sformatf(
                       "gate cycle %0d beam %0d: beat 0 TRUNC %0d ABORT %0d but tuser TRUNC %0d",
                       cycle,
                       beam,
                       st.data[0][32],
                       st.data[0][33],
                       st.user[0][9]
                       ));
      end
      bad = 0;
      for (int k = 0; k < GateBeats; k++) begin
        bit [63:0] mask;
        mask = (k == 0) ? mask0 : '1;
        if ((st.data[k] & mask) != (exp.data[k] & mask) ||
            (st.user[k] & 16'hFDFF) != (exp.user[k] & 16'hFDFF)) begin
          npa_log::error($sformatf(
                         "gate cycle %0d beam %0d LAW %0d ENTRY %0d beat %0d: expected %h tuser %h, seen %h tuser %h",
                         cycle,
                         beam,
                         st.data[0][7:0],
                         st.data[0][31:16],
                         k,
                         exp.data[k],
                         exp.user[k],
                         st.data[k],
                         st.user[k]
                         ));
          bad++;
        end
      end
      if (bad != 0) mismatches++;
      st.seq++;
    endfunction

    function int leftover();
      int count;
      count = 0;
      for (int b = 0; b < nbeam; b++) begin
        if (beam_state[b].data.size() != 0) begin
          npa_log::error(
              $sformatf(
              "gate beam %0d: partial result of %0d beats at the end", b, beam_state[b].data.size()
              ));
        end
        pull(b);
        count += beam_state[b].expected.size();
        beam_state[b].seq += beam_state[b].expected.size();
        beam_state[b].expected.delete();
      end
      return count;
    endfunction
  endclass

  // Beat 0 TRUNC of a gate result equals tdata TRUNC of its record's closing
  // beat, aborted records included. Returns the results compared.
  function automatic int cross_check_trunc(npa_rec_sb rec, npa_gate_sb gate);
    string kind;
    int compared;
    compared = 0;
    foreach (gate.trunc_seen[key]) begin
      if (rec.closing_trunc.exists(key)) begin
        compared++;
        if (gate.trunc_seen[key] != rec.closing_trunc[key]) begin
          case (rec.outcome[key])
            RecWhole: kind = "whole";
            RecTrunc: kind = "truncated";
            RecAbort: kind = "aborted";
            default:  kind = "lost";
          endcase
          npa_log::error($sformatf(
                         "gate beam %0d result %0d: beat 0 TRUNC %0d, expected %0d as in the closing beat of its %s record",
                         key >> 20,
                         key & 20'hFFFFF,
                         gate.trunc_seen[key],
                         rec.closing_trunc[key],
                         kind
                         ));
        end
      end
    end
    return compared;
  endfunction

endpackage
