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

  // ONE CYCLE
  import "DPI-C" function void npa_tfm_model_step(
    input chandle m,
    input int strobe,
    input int adc[128],
    input int ovr[128],
    input int trig,
    input int beat_taken,
    input int closing_taken,
    input int write,
    input int write_addr,
    input int write_data,
    input int write_strb,
    input int read,
    input int read_addr,
    output int read_resp,
    output int read_data,
    output int read_known,
    output int write_resp
  );
  import "DPI-C" function int npa_tfm_model_fire_element(input chandle m);
  import "DPI-C" function int npa_tfm_model_trig_out(input chandle m);
  import "DPI-C" function int npa_tfm_model_committed_beats(input chandle m);
  import "DPI-C" function int npa_tfm_model_group_due(input chandle m);
  import "DPI-C" function int npa_tfm_model_groups_left(input chandle m);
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
