// CORNER CASES
function longint pair_p16(int tx, int rx, int column, int row, output int active_pair);
  longint p16;
  npa_tfm_model_read_position(model, tx, rx, column, row, p16, active_pair);
  return p16;
endfunction

// Read positions at the ends of the capture, placed by T0 on a chosen pair:
// 0 count_before the first sample, 1 at the last, 2 at the last with phase 15/16,
// 3 at L - 1.5 with phase 8.
task t_tfm_read_corner(int kind);
  grid_t g;
  int tx;
  int rx;
  int column;
  int row;
  int active_pair;
  longint p16;
  longint target;
  int below;
  int first_window;
  int last_window;
  bring_up();
  g = small_grid(2);
  g.length = 64;
  g.start = 0;
  g.t0 = 0;
  g.aperture = 4095;
  configure(g);

  tx = g.tx_first;
  column = g.nx / 2;
  row = g.nz / 2;
  rx = -1;
  for (int r = 0; r < nch && rx < 0; r++) begin
    p16 = pair_p16(tx, r, column, row, active_pair);
    if (active_pair) rx = r;
  end
  if (rx < 0) begin
    fail("no active pair at the chosen pixel");
    return;
  end
  case (kind)
    0: target = -8;
    1: target = 16 * (g.length - 1);
    2: target = 16 * (g.length - 1) + 15;
    default: target = 16 * (g.length - 2) + 8;
  endcase
  g.t0 = int'((target - p16) * 64);
  if (g.t0 < -(1 << 23) || g.t0 >= (1 << 23)) begin
    fail($sformatf("T0 %0d does not fit its field", g.t0));
    return;
  end
  configure(g);
  p16 = pair_p16(tx, rx, column, row, active_pair);
  if (p16 != target) fail($sformatf("read position %0d after the T0 shift, expected %0d", p16, target));

  // Cover: windows count_before the capture and over its end
  below = 0;
  first_window = 0;
  last_window = 0;
  for (int y = 0; y < g.nz; y++) begin
    for (int j = 0; j < g.nx; j++) begin
      for (int r = 0; r < nch; r++) begin
        p16 = pair_p16(tx, r, j, y, active_pair);
        if (!active_pair) continue;
        if (p16 >>> 4 < -1) below++;
        if (p16 >>> 4 == -1 && (p16 & 15) != 0) first_window++;
        if (p16 >>> 4 == g.length - 1) last_window++;
      end
    end
  end
  $display("%s: %0d windows wholly before the capture, %0d over its start, %0d over its end", test_name,
           below, first_window, last_window);
  if (kind == 0 && (below == 0 || first_window == 0)) fail("no read position before the first sample");
  if ((kind == 1 || kind == 2) && last_window == 0) fail("no read position at the last sample");

  reflector.column = column;
  reflector.row = row;
  run_frames(1);
endtask

// A pixel whose aperture holds no receive element, or not the transmit element.
task t_tfm_aperture(bit transmit_outside);
  grid_t g;
  int empty;
  int tx_out;
  int active_pair;
  longint p16;
  int empty_pixel;
  bring_up();
  g = small_grid(2);
  g.tx_first = 0;
  g.tx_stride = nch - 1;
  g.nx = 32;
  g.nz = 8;
  g.length = 128;
  g.start = 0;
  g.x_off = -8 * 1024;
  g.z0 = 2048;
  g.dz = 2048;
  g.aperture = 256;
  configure(g);

  empty = 0;
  tx_out = 0;
  empty_pixel = -1;
  for (int y = 0; y < g.nz; y++) begin
    for (int j = 0; j < g.nx; j++) begin
      int receivers;
      int transmit;
      receivers = 0;
      for (int r = 0; r < nch; r++) begin
        p16 = pair_p16(r, r, j, y, active_pair);
        receivers += active_pair;
      end
      p16 = pair_p16(g.tx_first, g.tx_first, j, y, transmit);
      if (receivers == 0) begin
        empty++;
        if (empty_pixel < 0) empty_pixel = y * g.nx + j;
      end
      if (receivers > 0 && !transmit) tx_out++;
    end
  end
  $display("%s: %0d pixels with no receive element, %0d with receivers but not the transmit element",
           test_name, empty, tx_out);
  if (!transmit_outside && empty == 0) fail("no pixel without a receive element");
  if (transmit_outside && tx_out == 0) fail("no pixel outside the transmit element's aperture");

  reflector.column = 10;
  reflector.row = 2;
  run_frames(1);
  if (empty_pixel >= 0 && npa_tfm_model_last_pixel(model, empty_pixel) != 0) begin
    fail("a pixel with an empty aperture is not zero");
  end
endtask
