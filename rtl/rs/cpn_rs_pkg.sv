// Reed-Solomon codec definitions

package cpn_rs_pkg;

  localparam int RS_SYMBOL_W = 8;
  localparam int RS_MAX_T = 16;
  localparam int RS_MAX_PARITY = 2 * RS_MAX_T;
  localparam int RS_LOCATOR_LEN = RS_MAX_T + 1;
  localparam int RS_LANES = 4;
  localparam int RS_T_W = 5;
  localparam int RS_WORDS_W = 6;
  localparam int RS_DEGREE_W = 6;
  localparam int RS_ADDR_W = 8;
  localparam int RS_RAM_DEPTH = 256;

  // Low byte of the primitive polynomial 0x11D
  localparam logic [RS_SYMBOL_W-1:0] RS_POLY_LOW = 8'h1D;

  typedef logic [RS_SYMBOL_W-1:0] cpn_gf_t;

  // Codeword attributes carried from stage to stage
  typedef struct packed {
    logic [RS_T_W-1:0]     t;
    logic [RS_WORDS_W-1:0] data_words;
    logic [RS_ADDR_W-1:0]  base;
  } cpn_rs_cw_t;

  // Multiply by the generator
  function automatic cpn_gf_t cpn_gf_xtime(input cpn_gf_t value);
    return {value[RS_SYMBOL_W-2:0], 1'b0} ^ (value[RS_SYMBOL_W-1] ? RS_POLY_LOW : '0);
  endfunction

  // General product. Operand a may arrive late: it only gates the
  // multiples of b, which are formed from b alone.
  function automatic cpn_gf_t cpn_gf_mul(input cpn_gf_t a, input cpn_gf_t b);
    cpn_gf_t product;
    cpn_gf_t multiple;
    product  = '0;
    multiple = b;
    for (int k = 0; k < RS_SYMBOL_W; k++) begin
      if (a[k]) product ^= multiple;
      multiple = cpn_gf_xtime(multiple);
    end
    return product;
  endfunction

  // Multiplication by a constant as an 8 x 8 bit matrix, row r holding the
  // input bits that feed output bit r
  typedef logic [RS_SYMBOL_W-1:0][RS_SYMBOL_W-1:0] cpn_gf_matrix_t;

  function automatic cpn_gf_matrix_t cpn_gf_matrix(input cpn_gf_t factor);
    cpn_gf_matrix_t matrix;
    cpn_gf_t multiple;
    matrix   = '0;
    multiple = factor;
    for (int k = 0; k < RS_SYMBOL_W; k++) begin
      for (int r = 0; r < RS_SYMBOL_W; r++) matrix[r][k] = multiple[r];
      multiple = cpn_gf_xtime(multiple);
    end
    return matrix;
  endfunction

  function automatic cpn_gf_t cpn_gf_scale(input cpn_gf_t value, input cpn_gf_matrix_t matrix);
    cpn_gf_t product;
    for (int r = 0; r < RS_SYMBOL_W; r++) product[r] = ^(value & matrix[r]);
    return product;
  endfunction

  // The eight products value * alpha^k, from which any product with value
  // follows by one AND-XOR level
  typedef logic [RS_SYMBOL_W-1:0][RS_SYMBOL_W-1:0] cpn_gf_multiples_t;

  function automatic cpn_gf_multiples_t cpn_gf_multiples(input cpn_gf_t value);
    cpn_gf_multiples_t multiples;
    multiples[0] = value;
    for (int k = 1; k < RS_SYMBOL_W; k++) multiples[k] = cpn_gf_xtime(multiples[k-1]);
    return multiples;
  endfunction

  function automatic cpn_gf_t cpn_gf_mul_multiples(input cpn_gf_t a,
                                                   input cpn_gf_multiples_t multiples);
    cpn_gf_t product;
    product = '0;
    for (int k = 0; k < RS_SYMBOL_W; k++) begin
      if (a[k]) product ^= multiples[k];
    end
    return product;
  endfunction

  // Generator power alpha^exponent, any integer exponent
  function automatic cpn_gf_t cpn_gf_pow(input int exponent);
    int reduced;
    cpn_gf_t value;
    reduced = exponent % 255;
    if (reduced < 0) reduced += 255;
    value = 8'h01;
    for (int k = 0; k < reduced; k++) value = cpn_gf_xtime(value);
    return value;
  endfunction

  // Parity words of a codeword
  function automatic logic [RS_WORDS_W-1:0] cpn_rs_parity_count(input logic [RS_T_W-1:0] t);
    return RS_WORDS_W'(({1'b0, t} + 1'b1) >> 1);
  endfunction

endpackage
