package tb_framer_pkg;
  import ok_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int LTS_AMPLITUDE = 700;

  // stream of the burst under test
  int unsigned stream_seed = 1;
  index_t lts_start = '0;
  int lts_length = 64;
  int lts_guard = 16;
  real true_freq = 0.0;
  real antenna_phase[NANT] = '{0.0, 0.0};
  logic [1:0] lts_code[NMAX];

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic int noise(index_t index, int antenna, int part, int span);
    int unsigned hash;
    hash = mix(index ^ mix(stream_seed + 32'(antenna * 2 + part)));
    return int'(hash % (2 * span + 1)) - span;
  endfunction

  function automatic sample_t stream_sample(index_t index, int antenna);
    int relative;
    real angle;
    real re;
    real im;
    int code;
    sample_t result;
    relative = $signed(index - lts_start);
    if (relative >= -lts_guard && relative < 2 * lts_length) begin
      code = lts_code[(relative+lts_length)%lts_length];
      re = (code[0] ? -1.0 : 1.0) * LTS_AMPLITUDE;
      im = (code[1] ? -1.0 : 1.0) * LTS_AMPLITUDE;
      angle = 2.0 * PI * true_freq * relative + antenna_phase[antenna];
      result.re = SAMPLE_W'($rtoi($floor(re * $cos(angle) - im * $sin(angle) + 0.5)) +
                            noise(index, antenna, 0, 20));
      result.im = SAMPLE_W'($rtoi($floor(re * $sin(angle) + im * $cos(angle) + 0.5)) +
                            noise(index, antenna, 1, 20));
    end else begin
      result.re = SAMPLE_W'(noise(index, antenna, 0, 1500));
      result.im = SAMPLE_W'(noise(index, antenna, 1, 1500));
    end
    return result;
  endfunction

  // derotator as specified
  function automatic int sine_entry(int i);
    return $rtoi($floor(32767.0 * $sin(2.0 * PI * i / 1024.0) + 0.5));
  endfunction

  function automatic dero_t derotate(sample_t x, logic [31:0] phase);
    int k;
    int q;
    longint c;
    longint s;
    longint re;
    longint im;
    dero_t y;
    k = (int'(phase >> 22) + int'(phase[21])) % 1024;
    q = k % 256;
    case (k / 256)
      0: begin
        c = sine_entry(256 - q);
        s = sine_entry(q);
      end
      1: begin
        c = -sine_entry(q);
        s = sine_entry(256 - q);
      end
      2: begin
        c = -sine_entry(256 - q);
        s = -sine_entry(q);
      end
      default: begin
        c = sine_entry(q);
        s = -sine_entry(256 - q);
      end
    endcase
    re   = (longint'(x.re) * c + longint'(x.im) * s + 2048) >>> 12;
    im   = (longint'(x.im) * c - longint'(x.re) * s + 2048) >>> 12;
    y.re = DERO_W'(re > 32767 ? 32767 : re < -32768 ? -32768 : re);
    y.im = DERO_W'(im > 32767 ? 32767 : im < -32768 ? -32768 : im);
    return y;
  endfunction

  // phase function of one anchor
  function automatic logic [31:0] phase_at(index_t anchor, logic [31:0] anchor_phase,
                                           logic [31:0] freq, index_t index);
    logic [63:0] product;
    product = 64'(freq) * 64'(32'(index - anchor));
    return anchor_phase + product[31:0];
  endfunction

  // fine frequency as specified, with the library CORDIC at IN_W 18, ANGLE_W 16
  localparam longint CORDIC_TABLE[16] = '{
      64'h200000000000,
      64'h12e4051d9df3,
      64'h09fb385b5ee4,
      64'h051111d41dde,
      64'h028b0d430e59,
      64'h0145d7e15904,
      64'h00a2f61e5c28,
      64'h00517c5511d4,
      64'h0028be5346d1,
      64'h00145f2ebb31,
      64'h000a2f980092,
      64'h000517cc14a8,
      64'h00028be60ce0,
      64'h000145f306c1,
      64'h0000a2f9836b,
      64'h0000517cc1b7
  };

  function automatic int cordic_angle(longint x, longint y);
    localparam int G = 4;
    localparam int H = 4;
    localparam int Z = 20;
    longint cx;
    longint cy;
    longint next_x;
    longint accumulator;
    longint step;
    if (x == 0 && y == 0) return 0;
    if (x < 0) begin
      cx = -x * 16;
      cy = -y * 16;
      accumulator = 64'd1 << (Z - 1);
    end else begin
      cx = x * 16;
      cy = y * 16;
      accumulator = 0;
    end
    for (int i = 0; i < 16; i++) begin
      step = (CORDIC_TABLE[i] + (64'd1 << (47 - Z))) >>> (48 - Z);
      if (cy >= 0) begin
        next_x = cx + (cy >>> i);
        cy = cy - (cx >>> i);
        accumulator = accumulator + step;
      end else begin
        next_x = cx - (cy >>> i);
        cy = cy + (cx >>> i);
        accumulator = accumulator - step;
      end
      cx = next_x;
    end
    accumulator = (accumulator + (64'd1 << (H - 1))) & ((64'd1 << Z) - 1);
    return int'($signed(16'(accumulator >> H)));
  endfunction

  // lag-N sum Z over the fine window
  function automatic void lag_model(index_t first_path, int length, int window, bit two_ant,
                                    output longint z_re, output longint z_im);
    z_re = 0;
    z_im = 0;
    for (int a = 0; a < (two_ant ? 2 : 1); a++) begin
      for (int k = 0; k < window; k++) begin
        sample_t late;
        sample_t early;
        late  = stream_sample(first_path + index_t'(length + k), a);
        early = stream_sample(first_path + index_t'(k), a);
        z_re += longint'(late.re) * early.re + longint'(late.im) * early.im;
        z_im += longint'(late.im) * early.re - longint'(late.re) * early.im;
      end
    end
  endfunction

  function automatic logic [31:0] fine_model(index_t first_path, int length, int window, int log2n,
                                             bit two_ant, logic [31:0] coarse);
    longint z_re;
    longint z_im;
    longint spread;
    int high;
    int shift;
    int angle;
    logic [31:0] rho;
    logic [31:0] rounded;
    lag_model(first_path, length, window, two_ant, z_re, z_im);
    spread = (z_re < 0 ? ~z_re : z_re) | (z_im < 0 ? ~z_im : z_im);
    high   = -1;
    for (int bit_index = 0; bit_index < 40; bit_index++) begin
      if (spread[bit_index]) high = bit_index;
    end
    shift = high >= 15 ? high - 14 : 0;
    angle = cordic_angle(z_re >>> shift, z_im >>> shift);
    rho = (32'(angle) << 16) - (coarse << log2n);
    rounded = rho + (32'd1 << (log2n - 1));
    return 32'($signed(rounded) >>> log2n);
  endfunction

endpackage
