package npa_model_dpi_pkg;

  // MODEL LIFETIME
  import "DPI-C" function chandle npa_model_new(
    input int nch,
    input int cps,
    input int nbeam,
    input int adc_w,
    input int dly_depth,
    input int nlaw
  );
  import "DPI-C" function void npa_model_free(input chandle m);
  import "DPI-C" function void npa_model_reset(input chandle m);

  // PORT EVENTS
  import "DPI-C" function int npa_model_axi_write(
    input chandle m,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int npa_model_axi_read(
    input chandle m,
    input int addr,
    output int data
  );
  import "DPI-C" function void npa_model_strobe(
    input chandle m,
    input int adc[128],
    input int ovr[128]
  );
  import "DPI-C" function int npa_model_fire(input chandle m);
  import "DPI-C" function void npa_model_abort(input chandle m);
  import "DPI-C" function void npa_model_sync(input chandle m);

  // TIMED PORT EVENTS
  // Cycles are counted on the monitor's clock: the cycle that ends at the sampling edge.
  import "DPI-C" function int npa_model_axi_write_at(
    input chandle m,
    input longint cycle,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int npa_model_axi_read_at(
    input chandle m,
    input longint cycle,
    input int addr,
    output int data
  );
  import "DPI-C" function void npa_model_strobe_at(
    input chandle m,
    input longint cycle,
    input int adc[128],
    input int ovr[128]
  );
  import "DPI-C" function void npa_model_commit_at(
    input chandle m,
    input longint cycle
  );
  import "DPI-C" function void npa_model_swap_at(
    input chandle m,
    input longint cycle
  );
  import "DPI-C" function int npa_model_trigger_at(
    input chandle m,
    input longint cycle
  );

  // EXPECTED STREAMS
  import "DPI-C" function int npa_model_rec_avail(
    input chandle m,
    input int beam
  );
  import "DPI-C" function int npa_model_rec_pop(
    input chandle m,
    input int beam,
    output longint tdata,
    output int tuser,
    output int tlast
  );
  import "DPI-C" function int npa_model_gate_avail(
    input chandle m,
    input int beam
  );
  import "DPI-C" function int npa_model_gate_pop(
    input chandle m,
    input int beam,
    output longint tdata,
    output int tuser,
    output int tlast
  );
  import "DPI-C" function int npa_model_fire_times(
    input chandle m,
    input int ch,
    output int start,
    output int width
  );

  // APERTURE GAIN
  import "DPI-C" function int npa_model_post_norm(
    input int sample,
    input int wsum,
    input int norm_shift,
    input int norm
  );
  import "DPI-C" function int npa_model_recip(input int wsum);

endpackage
