// Wide-integer field and transform arithmetic for the NTT engine testbenches.
package ksv_ntt_model_pkg;

  localparam int unsigned NumBits = 256;
  localparam int unsigned WideBits = 2 * NumBits + 8;

  typedef logic [NumBits-1:0] num_t;
  typedef logic [WideBits-1:0] wide_t;
  typedef num_t num_array_t[];

  // FIELD
  // Every value of a field is below its modulus. R is 2^width, and the modulus must be odd and
  // below 2^(width - 1).
  typedef struct {
    num_t        modulus;
    int unsigned width;
    num_t        mont_one;   // R mod p
    num_t        r_inverse;  // R^-1 mod p
    logic [63:0] ninv;       // -p^-1 mod 2^64, as the context register holds it
  } field_t;

  function automatic num_t reduce(field_t f, wide_t value);
    /*verilator no_inline_task*/
    return num_t'(value % wide_t'(f.modulus));
  endfunction

  function automatic field_t field_init(num_t modulus, int unsigned width);
    /*verilator no_inline_task*/
    field_t f;
    wide_t  radix;
    wide_t  inverse;
    wide_t  neg_inverse;
    f.modulus = modulus;
    f.width = width;
    radix = wide_t'(1) << width;

    // p^-1 mod R by Newton's iteration, each step doubling the correct low bits
    inverse = wide_t'(1);
    for (int i = 0; i < 10; i++) begin
      inverse = (inverse * ((wide_t'(2) + radix - ((wide_t'(modulus) * inverse) % radix)) % radix))
          % radix;
    end
    neg_inverse = (radix - inverse) % radix;

    // p * (-p^-1) + 1 is a multiple of R, and its quotient by R is R^-1 mod p
    f.r_inverse = reduce(f, (wide_t'(modulus) * neg_inverse + 1) >> width);
    f.mont_one = reduce(f, radix);
    f.ninv = neg_inverse[63:0];
    return f;
  endfunction

  function automatic num_t add(field_t f, num_t a, num_t b);
    /*verilator no_inline_task*/
    return reduce(f, wide_t'(a) + wide_t'(b));
  endfunction

  function automatic num_t sub(field_t f, num_t a, num_t b);
    /*verilator no_inline_task*/
    return reduce(f, wide_t'(a) + wide_t'(f.modulus) - wide_t'(b));
  endfunction

  function automatic num_t mul(field_t f, num_t a, num_t b);
    /*verilator no_inline_task*/
    return reduce(f, wide_t'(a) * wide_t'(b));
  endfunction

  // x * y * R^-1 mod p
  function automatic num_t mont_mul(field_t f, num_t a, num_t b);
    /*verilator no_inline_task*/
    return mul(f, mul(f, a, b), f.r_inverse);
  endfunction

  function automatic num_t to_mont(field_t f, num_t a);
    /*verilator no_inline_task*/
    return reduce(f, wide_t'(a) << f.width);
  endfunction

  function automatic num_t from_mont(field_t f, num_t a);
    /*verilator no_inline_task*/
    return mul(f, a, f.r_inverse);
  endfunction

  function automatic num_t pow(field_t f, num_t base, longint unsigned exponent);
    /*verilator no_inline_task*/
    num_t result;
    num_t square;
    result = reduce(f, wide_t'(1));
    square = reduce(f, wide_t'(base));
    for (int i = 0; i < 64; i++) begin
      if (exponent[i]) begin
        result = mul(f, result, square);
      end
      if ((exponent >> i) <= 1) begin
        break;
      end
      square = mul(f, square, square);
    end
    return result;
  endfunction

  // Montgomery-form base and result
  function automatic num_t mont_pow(field_t f, num_t base, longint unsigned exponent);
    /*verilator no_inline_task*/
    return to_mont(f, pow(f, from_mont(f, base), exponent));
  endfunction

  // Multiplicative order 2^e of a root, or -1 when the order is not a power of two up to 2^64
  function automatic int root_log_order(field_t f, num_t root);
    /*verilator no_inline_task*/
    num_t value;
    num_t one;
    one   = reduce(f, wide_t'(1));
    value = root;
    for (int e = 0; e <= 64; e++) begin
      if (value == one) begin
        return e;
      end
      value = mul(f, value, value);
    end
    return -1;
  endfunction

  // INDEX ARITHMETIC
  function automatic longint unsigned bit_reverse(longint unsigned value, int unsigned width);
    /*verilator no_inline_task*/
    longint unsigned result;
    result = 0;
    for (int unsigned i = 0; i < width; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

  function automatic int unsigned popcount(longint unsigned value);
    /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    for (int i = 0; i < 64; i++) begin
      count += int'(value[i]);
    end
    return count;
  endfunction

  // TRANSFORMS
  // X[j] = sum over n of x[n] * w^(n * j), straight from the definition
  function automatic num_array_t dft(field_t f, num_array_t x, num_t w);
    /*verilator no_inline_task*/
    num_array_t result;
    num_t       step;
    num_t       power;
    num_t       sum;
    result = new[x.size()];
    step   = reduce(f, wide_t'(1));
    foreach (x[j]) begin
      sum   = '0;
      power = reduce(f, wide_t'(1));
      foreach (x[n]) begin
        sum   = add(f, sum, mul(f, x[n], power));
        power = mul(f, power, step);
      end
      result[j] = sum;
      step = mul(f, step, w);
    end
    return result;
  endfunction

  // The same transform by iterative radix-2 decimation in time, for a length of 2^log_n and a w
  // of order exactly 2^log_n
  function automatic num_array_t ntt(field_t f, num_array_t x, num_t w, int unsigned log_n);
    /*verilator no_inline_task*/
    num_array_t  a;
    num_t        w_len;
    num_t        twiddle;
    num_t        even;
    num_t        odd;
    int unsigned n;
    n = 1 << log_n;
    a = new[n];
    for (int unsigned i = 0; i < n; i++) begin
      a[bit_reverse(i, log_n)] = x[i];
    end
    for (int unsigned half = 1; half < n; half <<= 1) begin
      w_len = pow(f, w, longint'(n / (2 * half)));
      for (int unsigned start = 0; start < n; start += 2 * half) begin
        twiddle = reduce(f, wide_t'(1));
        for (int unsigned i = 0; i < half; i++) begin
          even = a[start+i];
          odd = mul(f, a[start+i+half], twiddle);
          a[start+i] = add(f, even, odd);
          a[start+i+half] = sub(f, even, odd);
          twiddle = mul(f, twiddle, w_len);
        end
      end
    end
    return a;
  endfunction

  // Transform of a column of 2^log_n elements with w of order 2^log_n, direct for short columns
  function automatic num_array_t transform(field_t f, num_array_t x, num_t w, int unsigned log_n);
    /*verilator no_inline_task*/
    if (log_n <= 5) begin
      return dft(f, x, w);
    end
    return ntt(f, x, w, log_n);
  endfunction

  // X[j] = sum over n of x[n] * (-1)^popcount(n & bit_reverse(j)), which radix-2 butterflies
  // (u + v, u - v) give when every twiddle is one
  function automatic num_array_t hadamard(field_t f, num_array_t x, int unsigned log_n);
    /*verilator no_inline_task*/
    num_array_t      result;
    longint unsigned row;
    num_t            sum;
    result = new[x.size()];
    foreach (x[j]) begin
      row = bit_reverse(j, log_n);
      sum = '0;
      foreach (x[n]) begin
        if (popcount(longint'(n) & row) % 2 == 1) begin
          sum = sub(f, sum, x[n]);
        end else begin
          sum = add(f, sum, x[n]);
        end
      end
      result[j] = sum;
    end
    return result;
  endfunction

  function automatic num_array_t array_to_mont(field_t f, num_array_t x);
    /*verilator no_inline_task*/
    num_array_t result;
    result = new[x.size()];
    foreach (x[i]) begin
      result[i] = to_mont(f, x[i]);
    end
    return result;
  endfunction

endpackage
