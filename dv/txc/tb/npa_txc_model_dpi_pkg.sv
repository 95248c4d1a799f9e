`timescale 1ns / 1ps
package npa_txc_model_dpi_pkg;

  // MODEL LIFETIME
  import "DPI-C" function chandle npa_txc_model_new(
    input int nch,
    input int dac_w,
    input int wave_depth,
    input int nwave,
    input int nlaw,
    input int cps
  );
  import "DPI-C" function void npa_txc_model_free(input chandle m);
  import "DPI-C" function void npa_txc_model_reset(input chandle m);

  // REGISTER PORT
  import "DPI-C" function int npa_txc_model_axi_write(
    input chandle m,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int npa_txc_model_axi_read(
    input chandle m,
    input int addr,
    output int data
  );

  // CYCLE
  import "DPI-C" function void npa_txc_model_step(
    input chandle m,
    input int strobe,
    input int trig_in
  );
  import "DPI-C" function int npa_txc_model_quiet(input chandle m);
  import "DPI-C" function int npa_txc_model_trig(input chandle m);
  import "DPI-C" function int npa_txc_model_irq(input chandle m);
  import "DPI-C" function int npa_txc_model_check(
    input chandle m,
    input int data[128],
    input int en[128],
    output int element,
    output int expected_data,
    output int expected_en
  );
  import "DPI-C" function int npa_txc_model_word(
    input chandle m,
    input int element
  );
  import "DPI-C" function int npa_txc_model_en(
    input chandle m,
    input int element
  );

  // STATE
  import "DPI-C" function longint npa_txc_model_cycle(input chandle m);
  import "DPI-C" function int npa_txc_model_armed(input chandle m);
  import "DPI-C" function int npa_txc_model_busy(input chandle m);
  import "DPI-C" function int npa_txc_model_phase(input chandle m);
  import "DPI-C" function int npa_txc_model_position(input chandle m);
  import "DPI-C" function int npa_txc_model_next_ready(input chandle m);
  import "DPI-C" function longint npa_txc_model_shots(input chandle m);
  import "DPI-C" function longint npa_txc_model_sweeps(input chandle m);
  import "DPI-C" function longint npa_txc_model_last_fire(input chandle m);
  import "DPI-C" function longint npa_txc_model_last_accept(input chandle m);
  import "DPI-C" function int npa_txc_model_constant(
    input chandle m,
    input string name
  );
  import "DPI-C" function longint npa_txc_model_shot_min(
    input chandle m,
    input int extent,
    input int en_lead,
    input int en_tail
  );
  import "DPI-C" function longint npa_txc_model_last_end(input chandle m);
  import "DPI-C" function int npa_txc_model_held(input chandle m);
  import "DPI-C" function longint npa_txc_model_overruns(input chandle m);
  import "DPI-C" function longint npa_txc_model_accepted(input chandle m);
  import "DPI-C" function int npa_txc_model_predict(
    input chandle m,
    input int law,
    input int select,
    input int element,
    input int n
  );
  import "DPI-C" function longint npa_txc_model_shot_value(
    input chandle m,
    input string name
  );
  import "DPI-C" function int npa_txc_model_problems(input chandle m);

endpackage
