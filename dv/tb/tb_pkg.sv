// Shared testbench helpers

package tb_pkg;

  // The package holds its one class, so the file is named after the package.
  /* verilator lint_off DECLFILENAME */
  // Each model owns one generator, so backpressure in one model never
  // changes the random stream of another.
  class tb_random;
    logic [63:0] state;

    function new(input logic [63:0] seed);
      reseed(seed);
    endfunction

    function void reseed(input logic [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      void'(next());
    endfunction

    function logic [31:0] next();
      state = state * 64'h5851_F42D_4C95_7F2D + 64'h1405_7B7E_F767_814F;
      return state[63:32] ^ state[31:0];
    endfunction


    // uniform in [0, bound)
    function int unsigned below(input int unsigned bound);
      if (bound == 0) return 0;
      return next() % bound;
    endfunction

    // true with probability num/den
    function bit chance(input int unsigned num, input int unsigned den);
      return below(den) < num;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  function automatic logic [31:0] mix32(input logic [31:0] value);
    logic [31:0] h;
    h = value;
    h = h ^ (h >> 16);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // Contents of a never-written memory beat, a hash of the word address and the seed
  function automatic logic [127:0] initial_beat(input logic [27:0] beat_addr,
                                                input logic [31:0] seed);
    logic [127:0] beat;
    logic [ 31:0] word_addr;
    for (int w = 0; w < 4; w++) begin
      word_addr = {2'b00, beat_addr, 2'b00} + 32'(w);
      beat[32*w+:32] = mix32(word_addr ^ mix32(seed ^ 32'h5EED_0001));
    end
    return beat;
  endfunction

  // Shader cluster colors and discards, as the Verification document defines them
  function automatic logic [31:0] shade_value(input logic [31:0] handle, input logic [31:0] px,
                                              input logic [31:0] py, input logic [31:0] channel);
    logic [31:0] mixed;
    mixed = handle ^ (px * 32'h85EB_CA77) ^ (py * 32'hC2B2_AE3D) ^ (channel * 32'h27D4_EB2F);
    return mixed * 32'h9E37_79B1;
  endfunction

  function automatic logic [159:0] shade_colors(input logic [31:0] handle, input logic [11:0] x,
                                                input logic [11:0] y);
    logic [159:0] colors;
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        colors[40*p+10*c+:10] =
            10'(shade_value(handle, 32'(x) + 32'(p & 1), 32'(y) + 32'(p >> 1), 32'(c)) >> 22);
      end
    end
    return colors;
  endfunction

  function automatic logic [3:0] shade_discards(input logic [31:0] handle, input logic [11:0] x,
                                                input logic [11:0] y);
    logic [3:0] discard;
    for (int p = 0; p < 4; p++) begin
      discard[p] = handle[31] &&
          (shade_value(handle, 32'(x) + 32'(p & 1), 32'(y) + 32'(p >> 1), 32'd4) >> 30) == 0;
    end
    return discard;
  endfunction

  // Latency with the given mean. One draw in eight is two to four times the
  // mean, so a quad can come back after every other tag of the pool has cycled.
  function automatic int unsigned spread_latency(tb_random rng, input int unsigned mean);
    int unsigned short_max;
    if (mean <= 1) return 1;
    if (rng.chance(1, 8)) return 2 * mean + rng.below(2 * mean + 1);
    short_max = (10 * mean) / 7;
    if (short_max < 2) short_max = 2;
    return 1 + rng.below(short_max - 1);
  endfunction

endpackage
