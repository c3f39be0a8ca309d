// =============================================================================
// lroc_tb_sensor.svh : sensor and front-end pulse model
// =============================================================================

// -----------------------------------------------------------------------------
// Pixel geometry (section 2.3)
// -----------------------------------------------------------------------------
class lroc_geom;
  static function int pixel(int col, int row);
    return 192 * col + row;
  endfunction

  static function int col_of(int pixel);
    return pixel / 192;
  endfunction

  static function int row_of(int pixel);
    return pixel % 192;
  endfunction

  static function int ccol(int pixel);
    return col_of(pixel) / 8;
  endfunction

  static function int rrow(int pixel);
    return row_of(pixel) / 2;
  endfunction

  static function int rcol(int pixel);
    return (col_of(pixel) % 8) / 2;
  endfunction

  static function int pix_in_region(int pixel);
    return 2 * (row_of(pixel) % 2) + (col_of(pixel) % 2);
  endfunction

  // region number: core column, region row, region column
  static function int region(int pixel);
    return (ccol(pixel) * 96 + rrow(pixel)) * 4 + rcol(pixel);
  endfunction

  static function int region_of(int ccol, int rrow, int rcol);
    return (ccol * 96 + rrow) * 4 + rcol;
  endfunction

  // pixel of a region and its pixel-in-region index
  static function int region_pixel(int region, int index);
    int cc;
    int rr;
    int rc;
    rc = region % 4;
    rr = (region / 4) % 96;
    cc = region / 384;
    return pixel(cc * 8 + rc * 2 + index % 2, rr * 2 + index / 2);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Pulses
// -----------------------------------------------------------------------------
// The discriminator is high from the middle of crossing rise to the middle of
// crossing fall, so it is seen high in fall - rise crossings.
class lroc_pulse;
  int pixel;
  int rise;
  int fall;
  bit injected = 1'b0;

  function int length();
    return fall - rise;
  endfunction
endclass

class lroc_pulse_list;
  lroc_pulse items[$];
endclass

class lroc_request;
  int pixel;
  int width;
  bit injected;
endclass

class lroc_request_list;
  lroc_request items[$];
endclass

class lroc_int_list;
  int items[$];
endclass

class lroc_disc_change;
  int pixel;
  bit value;
endclass

// -----------------------------------------------------------------------------
// Sensor
// -----------------------------------------------------------------------------
class lroc_sensor;
  int               n_col;
  lroc_rng          rng;
  lroc_request_list requests[int];
  lroc_int_list     falls[int];
  lroc_pulse        high[int];
  int               hits_requested = 0;
  int               pileups        = 0;
  int               last_request   = -1;

  // injection response
  int               inj_width[int];
  int               inj_default_width = 3;

  function new(int n_col, int unsigned seed);
    this.n_col = n_col;
    rng        = new(seed);
  endfunction

  function int pixels();
    return n_col * `LROC_PIX_PER_COL;
  endfunction

  // ---------------------------------------------------------------------------
  // Hit lists
  // ---------------------------------------------------------------------------
  function void hit(int col, int row, int crossing, int width);
    hit_pixel(lroc_geom::pixel(col, row), crossing, width);
  endfunction

  function void hit_pixel(int pixel, int crossing, int width, bit injected = 1'b0);
    lroc_request request;
    if (pixel < 0 || pixel >= pixels() || width < 1) begin
      lroc_report::error($sformatf("sensor: bad hit pixel %0d width %0d", pixel, width));
      return;
    end
    request          = new;
    request.pixel    = pixel;
    request.width    = width;
    request.injected = injected;
    if (!requests.exists(crossing)) requests[crossing] = new;
    requests[crossing].items.push_back(request);
    hits_requested++;
    if (crossing > last_request) last_request = crossing;
  endfunction

  // Cluster of pixels around a seed, widths spread around the seed's.
  function void cluster(int col, int row, int crossing, int width, int size);
    int dcol[4] = '{0, 1, 0, 1};
    int drow[4] = '{0, 0, 1, 1};
    for (int k = 0; k < size && k < 4; k++) begin
      int c;
      int r;
      c = col + dcol[k];
      r = row + drow[k];
      if (c < 8 * n_col && r < 192) hit(c, r, crossing, (width > 1 && k > 0) ? width - 1 : width);
    end
  endfunction

  // Random two-pixel clusters and noisy single pixels at a given rate.
  function void background(int from, int to, real cluster_rate, real noise_rate,
                           int min_width = 1, int max_width = 8);
    real mean_clusters;
    real mean_noise;
    mean_clusters = cluster_rate * real'(pixels()) / 2.0;
    mean_noise    = noise_rate * real'(pixels());
    for (int crossing = from; crossing <= to; crossing++) begin
      int n;
      n = poisson(mean_clusters);
      for (int k = 0; k < n; k++) begin
        int col;
        int row;
        col = rng.below(8 * n_col);
        row = rng.below(192);
        if (rng.chance(1, 2) && col + 1 < 8 * n_col) begin
          hit(col, row, crossing, rng.range(min_width, max_width));
          hit(col + 1, row, crossing, rng.range(min_width, max_width));
        end else begin
          hit(col, row, crossing, rng.range(min_width, max_width));
          if (row + 1 < 192) hit(col, row + 1, crossing, rng.range(min_width, max_width));
        end
      end
      n = poisson(mean_noise);
      for (int k = 0; k < n; k++) hit_pixel(rng.below(pixels()), crossing, rng.range(1, 3));
    end
  endfunction

  function int poisson(real mean);
    real limit;
    real product;
    int  count;
    if (mean <= 0.0) return 0;
    if (mean > 30.0) return int'(mean + $sqrt(mean) * gauss());
    limit   = $exp(-mean);
    product = 1.0;
    count   = -1;
    do begin
      count++;
      product = product * ((real'(rng.next() % 1000000) + 0.5) / 1000000.0);
    end while (product > limit);
    return count;
  endfunction

  function real gauss();
    real sum;
    sum = 0.0;
    for (int k = 0; k < 12; k++) sum += real'(rng.next() % 1000000) / 1000000.0;
    return sum - 6.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Injection response: a pulse in the crossing the strobe rises
  // ---------------------------------------------------------------------------
  // The testbench raises the discriminator itself when this returns a pulse,
  // and hands the edge to the model at the next mid-crossing.
  function lroc_pulse inject(int pixel, int crossing);
    int        width;
    lroc_pulse pulse;
    width = inj_width.exists(pixel) ? inj_width[pixel] : inj_default_width;
    pulse = apply_request(pixel, crossing, width, 1'b1);
    if (pulse != null) inj_edges.push_back(pulse);
    return pulse;
  endfunction

  // ---------------------------------------------------------------------------
  // One crossing: rises and pile-up first, then falls
  // ---------------------------------------------------------------------------
  lroc_pulse       inj_edges[$];

  function void step(int crossing, ref lroc_disc_change changes[$], ref lroc_pulse edges[$]);
    lroc_disc_change change;
    if (requests.exists(crossing)) begin
      foreach (requests[crossing].items[k]) begin
        lroc_request request;
        lroc_pulse   pulse;
        request = requests[crossing].items[k];
        pulse   = apply_request(request.pixel, crossing, request.width, request.injected);
        if (pulse != null) begin
          change       = new;
          change.pixel = pulse.pixel;
          change.value = 1'b1;
          changes.push_back(change);
          edges.push_back(pulse);
        end
      end
      requests.delete(crossing);
    end
    if (falls.exists(crossing)) begin
      foreach (falls[crossing].items[k]) begin
        int pixel;
        pixel = falls[crossing].items[k];
        if (high.exists(pixel) && high[pixel].fall == crossing) begin
          high.delete(pixel);
          change       = new;
          change.pixel = pixel;
          change.value = 1'b0;
          changes.push_back(change);
        end
      end
      falls.delete(crossing);
    end
  endfunction

  // Returns the new pulse, or null when the pixel was still high.
  function lroc_pulse apply_request(int pixel, int crossing, int width, bit injected);
    lroc_pulse pulse;
    if (high.exists(pixel)) begin
      // pile-up: the pixel is still high, so no new edge, only a longer pulse
      pileups++;
      if (crossing + width > high[pixel].fall) begin
        high[pixel].fall = crossing + width;
        add_fall(pixel, crossing + width);
      end
      return null;
    end
    pulse          = new;
    pulse.pixel    = pixel;
    pulse.rise     = crossing;
    pulse.fall     = crossing + width;
    pulse.injected = injected;
    high[pixel]    = pulse;
    add_fall(pixel, pulse.fall);
    return pulse;
  endfunction

  function void add_fall(int pixel, int crossing);
    if (!falls.exists(crossing)) falls[crossing] = new;
    falls[crossing].items.push_back(pixel);
  endfunction
endclass
