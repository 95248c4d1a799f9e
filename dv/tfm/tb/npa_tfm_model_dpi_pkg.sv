`timescale 1ns / 1ps
package npa_tfm_model_dpi_pkg;

  // MODEL LIFETIME
  import "DPI-C" function chandle npa_tfm_model_new(
    input int nch,
    input int cps,
    input int adc_w,
    input int ascan_depth,
    input int npix_max
  );
  import "DPI-C" function void npa_tfm_model_free(input chandle m);
  import "DPI-C" function void npa_tfm_model_reset(input chandle m);

  // REGISTER PORT
  import "DPI-C" function int npa_tfm_model_axi_write(
    input chandle m,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int npa_tfm_model_axi_read(
    input chandle m,
    input int addr,
    output int data
  );

  // ADC AND PULSER
  import "DPI-C" function void npa_tfm_model_strobe(
    input chandle m,
    input int adc[128],
    input int ovr[128]
  );
  import "DPI-C" function void npa_tfm_model_fire(
    input chandle m,
    input int element,
    input longint fire_index
  );
  import "DPI-C" function void npa_tfm_model_trigger_accepted(input chandle m);
  import "DPI-C" function void npa_tfm_model_trigger_lost(input chandle m);
  import "DPI-C" function void npa_tfm_model_strobe_too_soon(input chandle m);
  import "DPI-C" function void npa_tfm_model_end_early(
    input chandle m,
    input int watchdog
  );
  import "DPI-C" function void npa_tfm_model_settle(input chandle m);

  // IMAGE STREAM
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

  // STATE
  import "DPI-C" function int npa_tfm_model_armed(input chandle m);
  import "DPI-C" function int npa_tfm_model_in_frame(input chandle m);
  import "DPI-C" function int npa_tfm_model_irq(input chandle m);
  import "DPI-C" function int npa_tfm_model_tx_position(input chandle m);
  import "DPI-C" function longint npa_tfm_model_wall_index(input chandle m);
  import "DPI-C" function int npa_tfm_model_frames_closed(input chandle m);
  import "DPI-C" function int npa_tfm_model_frames_dropped(input chandle m);
  import "DPI-C" function int npa_tfm_model_last_pixel(
    input chandle m,
    input int index
  );
  import "DPI-C" function int npa_tfm_model_problems(input chandle m);
  import "DPI-C" function void npa_tfm_model_read_position(
    input chandle m,
    input int tx,
    input int rx,
    input int column,
    input int row,
    output longint p16,
    output int active
  );

endpackage
