class ml_fft_model;
  int re[FFT_POINTS];
  int im[FFT_POINTS];
  int exponent;

  static bit tables_ready = 0;
  static int cosine[FFT_POINTS];
  static int sine[FFT_POINTS];

  // TWIDDLE TABLE
  static function void make_tables();
    real angle;
    if (tables_ready) return;
    for (int e = 0; e < FFT_POINTS; e++) begin
      angle = 6.283185307179586 * real'(e) / real'(FFT_POINTS);
      cosine[e] = int'($floor(16384.0 * $cos(angle) + 0.5));
      sine[e] = int'($floor(16384.0 * $sin(angle) + 0.5));
    end
    tables_ready = 1;
  endfunction

  static function int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  static function int shift_for(int peak);
    if (peak < 4096) return 0;
    if (peak < 8192) return 1;
    if (peak < 16384) return 2;
    return 3;
  endfunction

  // Peak of a set of points, as the pass-0 rule sees them when each is loaded once
  function int peak();
    int value = 0;
    for (int n = 0; n < FFT_POINTS; n++) begin
      if (magnitude(re[n]) > value) value = magnitude(re[n]);
      if (magnitude(im[n]) > value) value = magnitude(im[n]);
    end
    return value;
  endfunction

  static function int digit_reverse(int n);
    int k = 0;
    for (int digit = 0; digit < FFT_PASSES; digit++) k = (k << 2) | ((n >> (2 * digit)) & 3);
    return k;
  endfunction

  // In place, natural order in and out. load_peak is the pass-0 peak P.
  function void transform(bit inverse, int load_peak);
    int next_re[FFT_POINTS];
    int next_im[FFT_POINTS];
    int a_re[4], a_im[4], y_re[4], y_im[4];
    int peak_in = load_peak;

    make_tables();
    exponent = 0;

    for (int pass = 0; pass < FFT_PASSES; pass++) begin
      int stride = 1 << (2 * (FFT_PASSES - 1 - pass));
      int shift = shift_for(peak_in);
      int round = (shift > 0) ? (1 << (shift - 1)) : 0;
      int peak_out = 0;

      exponent += shift;

      for (int group = 0; group < FFT_POINTS; group += 4 * stride) begin
        for (int r = 0; r < stride; r++) begin
          for (int l = 0; l < 4; l++) begin
            a_re[l] = re[group+r+l*stride];
            a_im[l] = im[group+r+l*stride];
          end
          a_re[0] += round;
          a_im[0] += round;

          // Butterfly, j a = (-Q, I)
          y_re[0] = a_re[0] + a_re[1] + a_re[2] + a_re[3];
          y_im[0] = a_im[0] + a_im[1] + a_im[2] + a_im[3];
          y_re[2] = a_re[0] - a_re[1] + a_re[2] - a_re[3];
          y_im[2] = a_im[0] - a_im[1] + a_im[2] - a_im[3];
          y_re[1] = a_re[0] + a_im[1] - a_re[2] - a_im[3];
          y_im[1] = a_im[0] - a_re[1] - a_im[2] + a_re[3];
          y_re[3] = a_re[0] - a_im[1] - a_re[2] + a_im[3];
          y_im[3] = a_im[0] + a_re[1] - a_im[2] - a_re[3];
          if (inverse) begin
            int swap_re = y_re[1];
            int swap_im = y_im[1];
            y_re[1] = y_re[3];
            y_im[1] = y_im[3];
            y_re[3] = swap_re;
            y_im[3] = swap_im;
          end

          for (int m = 0; m < 4; m++) begin
            int e = m * r * (1 << (2 * pass));
            int w_re = cosine[e];
            int w_im = inverse ? sine[e] : -sine[e];
            int yr = y_re[m] >>> shift;
            int yi = y_im[m] >>> shift;
            int z_re = (yr * w_re - yi * w_im + 8192) >>> 14;
            int z_im = (yr * w_im + yi * w_re + 8192) >>> 14;
            next_re[group+r+m*stride] = z_re;
            next_im[group+r+m*stride] = z_im;
            if (magnitude(z_re) > peak_out) peak_out = magnitude(z_re);
            if (magnitude(z_im) > peak_out) peak_out = magnitude(z_im);
          end
        end
      end

      re = next_re;
      im = next_im;
      peak_in = peak_out;
    end

    // Digit-reversed to natural bin order
    for (int n = 0; n < FFT_POINTS; n++) begin
      next_re[digit_reverse(n)] = re[n];
      next_im[digit_reverse(n)] = im[n];
    end
    re = next_re;
    im = next_im;
  endfunction

  // FLOATING REFERENCE
  // Radix-2 transform in double precision, to check the exact model against
  // the transform it approximates
  static function void reference(bit inverse, ref real x_re[FFT_POINTS], ref real x_im[FFT_POINTS]);
    real t_re, t_im, w_re, w_im, angle;
    int j = 0;
    for (int i = 0; i < FFT_POINTS - 1; i++) begin
      int bit_mask;
      if (i < j) begin
        t_re = x_re[i];
        t_im = x_im[i];
        x_re[i] = x_re[j];
        x_im[i] = x_im[j];
        x_re[j] = t_re;
        x_im[j] = t_im;
      end
      bit_mask = FFT_POINTS >> 1;
      while ((j & bit_mask) != 0) begin
        j ^= bit_mask;
        bit_mask >>= 1;
      end
      j |= bit_mask;
    end
    for (int length = 2; length <= FFT_POINTS; length <<= 1) begin
      for (int start = 0; start < FFT_POINTS; start += length) begin
        for (int k = 0; k < length / 2; k++) begin
          angle = (inverse ? 6.283185307179586 : -6.283185307179586) * real'(k) / real'(length);
          w_re = $cos(angle);
          w_im = $sin(angle);
          t_re = x_re[start+k+length/2] * w_re - x_im[start+k+length/2] * w_im;
          t_im = x_re[start+k+length/2] * w_im + x_im[start+k+length/2] * w_re;
          x_re[start+k+length/2] = x_re[start+k] - t_re;
          x_im[start+k+length/2] = x_im[start+k] - t_im;
          x_re[start+k] += t_re;
          x_im[start+k] += t_im;
        end
      end
    end
  endfunction
endclass
