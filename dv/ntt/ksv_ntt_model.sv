package ksv_ntt_ref_pkg;

  typedef logic [255:0] value_t;
  typedef logic [511:0] product_t;
  typedef value_t value_array_t[];

  class ksv_ntt_model;
    value_t      modulus;
    int unsigned width;      // ElemWidth, R = 2^width
    value_t      r_inverse;  // R^-1 mod p

    // Vectors up to this length take the formula directly
    static int unsigned direct_limit = 64;

    function new(value_t p, int unsigned elem_width);
      product_t x;
      modulus = p;
      width = elem_width;

      // R^-1 by halving 1 modulo p, width times
      x = 1;
      for (int i = 0; i < elem_width; i++) begin
        if (x[0]) x = x + product_t'(p);
        x = x >> 1;
      end
      r_inverse = value_t'(x);
    endfunction

    // FIELD
    function value_t mul(value_t a, value_t b);
      product_t x = product_t'(a) * product_t'(b);
      return value_t'(x % product_t'(modulus));
    endfunction

    function value_t add(value_t a, value_t b);
      product_t s = product_t'(a) + product_t'(b);
      if (s >= product_t'(modulus)) s = s - product_t'(modulus);
      return value_t'(s);
    endfunction

    function value_t pow(value_t base, longint unsigned exponent);
      value_t result = 1;
      value_t square = base;
      while (exponent != 0) begin
        if (exponent[0]) result = mul(result, square);
        square = mul(square, square);
        exponent = exponent >> 1;
      end
      return result;
    endfunction

    // Plain value of a Montgomery-form operand
    function value_t plain(value_t mont);
      return mul(mont, r_inverse);
    endfunction

    // TRANSFORM
    // X[j] = c * h^j * sum over i of (a * g^i * x[i]) * w^(i * j), with Montgomery-form w, a, g,
    // c and h, and x in either domain, because the transform is linear in x.
    function value_array_t transform(value_array_t x, value_t w_mont, bit prescale,
                                     value_t a_mont, value_t g_mont, bit postscale,
                                     value_t c_mont, value_t h_mont, bit force_direct = 1'b0,
                                     bit force_radix2 = 1'b0);
      value_array_t y;
      value_array_t result;
      value_t       w = plain(w_mont);
      int unsigned  n = x.size();

      y = new[n];
      if (prescale) begin
        value_t factor = plain(a_mont);
        value_t ratio = plain(g_mont);
        for (int unsigned i = 0; i < n; i++) begin
          y[i] = mul(x[i], factor);
          factor = mul(factor, ratio);
        end
      end else begin
        foreach (x[i]) y[i] = x[i];
      end

      // A root of one gives the Walsh-Hadamard form of the specification
      if (w == 1) result = hadamard(y);
      else if (force_direct || (!force_radix2 && n <= direct_limit)) result = direct(y, w);
      else result = radix2(y, w);

      if (postscale) begin
        value_t factor = plain(c_mont);
        value_t ratio = plain(h_mont);
        for (int unsigned j = 0; j < n; j++) begin
          result[j] = mul(result[j], factor);
          factor = mul(factor, ratio);
        end
      end
      return result;
    endfunction

    function value_t sub(value_t a, value_t b);
      return (a >= b) ? a - b : value_t'(product_t'(a) + product_t'(modulus) - product_t'(b));
    endfunction

    // X[j] = sum over i of x[i] * (-1)^popcount(i & rev(j)), rev reversing the low log2(N) bits
    function value_array_t hadamard(value_array_t x);
      value_array_t h = new[x.size()];
      value_array_t result = new[x.size()];
      int unsigned  n = x.size();
      int unsigned  bits = $clog2(n);

      foreach (x[i]) h[i] = x[i];
      for (int unsigned half = 1; half < n; half <<= 1) begin
        for (int unsigned base = 0; base < n; base += 2 * half) begin
          for (int unsigned i = base; i < base + half; i++) begin
            value_t u = h[i];
            value_t v = h[i+half];
            h[i] = add(u, v);
            h[i+half] = sub(u, v);
          end
        end
      end
      foreach (result[j]) begin
        int unsigned r = 0;
        for (int b = 0; b < bits; b++) r |= ((j >> b) & 1) << (bits - 1 - b);
        result[j] = h[r];
      end
      return result;
    endfunction

    // The formula term by term
    function value_array_t direct(value_array_t x, value_t w);
      value_array_t result = new[x.size()];
      value_t       step = 1;
      foreach (result[j]) begin
        value_t sum = 0;
        value_t power = 1;
        foreach (x[i]) begin
          sum = add(sum, mul(x[i], power));
          power = mul(power, step);
        end
        result[j] = sum;
        step = mul(step, w);
      end
      return result;
    endfunction

    // Iterative radix-2 decimation in time. Both outputs of a butterfly take their own power of
    // the level's root, so the transform holds for any w with w^N = 1, also one of lower order
    // where w^(N/2) is not -1.
    function value_array_t radix2(value_array_t x, value_t w);
      value_array_t a = new[x.size()];
      int unsigned  n = x.size();
      int unsigned  bits = $clog2(n);
      value_t       level_root[];

      foreach (x[i]) begin
        int unsigned r = 0;
        for (int b = 0; b < bits; b++) r |= ((i >> b) & 1) << (bits - 1 - b);
        a[r] = x[i];
      end

      // the root of a level of length 2^s is w^(N / 2^s), found by squaring from w
      level_root = new[bits + 1];
      level_root[bits] = w;
      for (int s = bits - 1; s >= 0; s--) level_root[s] = mul(level_root[s+1], level_root[s+1]);

      for (int s = 1; s <= bits; s++) begin
        int unsigned len = 1 << s;
        int unsigned half = len >> 1;
        value_t      twiddle[] = new[len];
        twiddle[0] = 1;
        for (int unsigned j = 1; j < len; j++) twiddle[j] = mul(twiddle[j-1], level_root[s]);
        for (int unsigned base = 0; base < n; base += len) begin
          for (int unsigned j = 0; j < half; j++) begin
            value_t even = a[base+j];
            value_t odd = a[base+j+half];
            a[base+j] = add(even, mul(odd, twiddle[j]));
            a[base+j+half] = add(even, mul(odd, twiddle[j+half]));
          end
        end
      end
      return a;
    endfunction
  endclass

endpackage
