// Line codes of the upstream burst: GF(2^8), RS(248,216), header HEC, CRC-8 and BIP-32

package olv_usrx_codec_pkg;

  typedef logic [7:0] sym_t;
  typedef sym_t sym_q_t[$];
  typedef logic [31:0] word_q_t[$];

  localparam int FieldPoly = 'h11d;
  localparam int ParitySymbols = 32;
  localparam int CorrectLimit = 16;
  localparam int HecGenerator = 'h1539;
  localparam int Crc8Generator = 'h07;

  // GF(2^8) tables
  int gf_exp[512];
  int gf_log[256];
  bit gf_ready;

  function automatic void gf_init();
    int value;
    if (gf_ready) return;
    value = 1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = value;
      gf_log[value] = i;
      value <<= 1;
      if (value & 'h100) value ^= FieldPoly;
    end
    for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i-255];
    gf_log[0] = -1;
    gf_ready  = 1;
  endfunction

  function automatic sym_t gf_mul(sym_t a, sym_t b);
    if (a == 0 || b == 0) return 0;
    return sym_t'(gf_exp[gf_log[a]+gf_log[b]]);
  endfunction

  function automatic sym_t gf_inv(sym_t a);
    return sym_t'(gf_exp[(255-gf_log[a])%255]);
  endfunction

  function automatic sym_t gf_div(sym_t a, sym_t b);
    return gf_mul(a, gf_inv(b));
  endfunction

  function automatic sym_t gf_pow(int power);
    power %= 255;
    if (power < 0) power += 255;
    return sym_t'(gf_exp[power]);
  endfunction

  // Polynomials are arrays with coefficient i at index i
  function automatic int poly_degree(const ref sym_t poly[$]);
    for (int i = poly.size() - 1; i >= 0; i--) if (poly[i] != 0) return i;
    return -1;
  endfunction

  function automatic sym_t poly_eval(sym_t poly[$], sym_t x);
    sym_t result = 0;
    for (int i = poly.size() - 1; i >= 0; i--) result = gf_mul(result, x) ^ poly[i];
    return result;
  endfunction

  function automatic sym_q_t poly_mul(sym_t a[$], sym_t b[$]);
    sym_t result[$];
    for (int i = 0; i < a.size() + b.size() - 1; i++) result.push_back(0);
    foreach (a[i]) foreach (b[j]) result[i+j] ^= gf_mul(a[i], b[j]);
    return result;
  endfunction

  function automatic void poly_trim(ref sym_t poly[$]);
    while (poly.size() > 1 && poly[poly.size()-1] == 0) void'(poly.pop_back());
  endfunction

  // RS(248,216) generator, roots alpha^0 to alpha^31, monic
  function automatic sym_q_t rs_generator();
    sym_t generator[$] = '{8'd1};
    gf_init();
    for (int i = 0; i < ParitySymbols; i++) generator = poly_mul(generator, '{gf_pow(i), 8'd1});
    return generator;
  endfunction

  // Symbols of a codeword in line order, highest degree first
  function automatic sym_q_t words_to_symbols(const ref logic [31:0] words[$]);
    sym_t symbols[$];
    foreach (words[i]) for (int b = 3; b >= 0; b--) symbols.push_back(words[i][8*b+:8]);
    return symbols;
  endfunction

  function automatic word_q_t symbols_to_words(const ref sym_t symbols[$]);
    logic [31:0] words[$];
    for (int i = 0; i + 3 < symbols.size(); i += 4)
    words.push_back({symbols[i], symbols[i+1], symbols[i+2], symbols[i+3]});
    return words;
  endfunction

  // Systematic encoder: parity is data * x^32 mod g
  function automatic word_q_t rs_encode(logic [31:0] data[$]);
    sym_t generator[$] = rs_generator();
    sym_t remainder[ParitySymbols];
    sym_t symbols[$] = words_to_symbols(data);
    sym_t parity[$];
    sym_t feedback;
    foreach (remainder[i]) remainder[i] = 0;
    foreach (symbols[j]) begin
      feedback = symbols[j] ^ remainder[ParitySymbols-1];
      for (int i = ParitySymbols - 1; i > 0; i--)
      remainder[i] = remainder[i-1] ^ gf_mul(feedback, generator[i]);
      remainder[0] = gf_mul(feedback, generator[0]);
    end
    for (int i = ParitySymbols - 1; i >= 0; i--) parity.push_back(remainder[i]);
    return symbols_to_words(parity);
  endfunction

  // S_i = r(alpha^i), Horner over the line order
  function automatic sym_q_t rs_syndromes(const ref sym_t received[$]);
    sym_t syndromes[$];
    sym_t x, value;
    gf_init();
    for (int i = 0; i < ParitySymbols; i++) begin
      x = gf_pow(i);
      value = 0;
      foreach (received[j]) value = gf_mul(value, x) ^ received[j];
      syndromes.push_back(value);
    end
    return syndromes;
  endfunction

  // Decoder by Euclid's algorithm (Sugiyama), Chien search and Forney. Returns 1 on success with
  // the codeword corrected in place; the result is checked against the received word before it
  // is accepted, so a miscorrection beyond 16 symbols reads as a failure.
  function automatic bit rs_decode(ref logic [31:0] words[$], output int symbols_corrected);
    sym_t received [$] = words_to_symbols(words);
    sym_t corrected[$];
    sym_t syndromes[$] = rs_syndromes(received);
    sym_t rem_prev[$], rem_curr[$], loc_prev[$], loc_curr[$];
    sym_t quotient[$], next_rem[$], next_loc[$], product[$];
    sym_t lambda[$], omega[$], derivative[$];
    sym_t scale, lead, x_inv, denominator;
    int length = received.size();
    int degree_rem, degree_div, shift, roots, lambda_degree;
    bit all_zero = 1;

    symbols_corrected = 0;
    foreach (syndromes[i]) if (syndromes[i] != 0) all_zero = 0;
    if (all_zero) return 1;

    // Euclid on x^32 and S(x) until the remainder falls below degree 16
    rem_prev = {};
    for (int i = 0; i < ParitySymbols; i++) rem_prev.push_back(0);
    rem_prev.push_back(1);
    rem_curr = syndromes;
    loc_prev = '{8'd0};
    loc_curr = '{8'd1};
    while (poly_degree(
        rem_curr
    ) >= CorrectLimit) begin
      next_rem   = rem_prev;
      degree_div = poly_degree(rem_curr);
      quotient   = {};
      for (int i = 0; i < next_rem.size(); i++) quotient.push_back(0);
      lead = gf_inv(rem_curr[degree_div]);
      degree_rem = poly_degree(next_rem);
      while (degree_rem >= degree_div) begin
        shift = degree_rem - degree_div;
        scale = gf_mul(next_rem[degree_rem], lead);
        quotient[shift] ^= scale;
        for (int i = 0; i <= degree_div; i++) next_rem[i+shift] ^= gf_mul(scale, rem_curr[i]);
        degree_rem = poly_degree(next_rem);
      end
      poly_trim(quotient);
      product  = poly_mul(quotient, loc_curr);
      next_loc = loc_prev;
      while (next_loc.size() < product.size()) next_loc.push_back(0);
      foreach (product[i]) next_loc[i] ^= product[i];
      poly_trim(next_loc);
      poly_trim(next_rem);
      rem_prev = rem_curr;
      rem_curr = next_rem;
      loc_prev = loc_curr;
      loc_curr = next_loc;
    end

    if (loc_curr[0] == 0) return 0;
    scale = gf_inv(loc_curr[0]);
    foreach (loc_curr[i]) lambda.push_back(gf_mul(loc_curr[i], scale));
    foreach (rem_curr[i]) omega.push_back(gf_mul(rem_curr[i], scale));
    lambda_degree = poly_degree(lambda);
    if (lambda_degree < 1 || lambda_degree > CorrectLimit) return 0;
    for (int i = 1; i < lambda.size(); i++) derivative.push_back((i % 2) ? lambda[i] : 8'd0);
    if (derivative.size() == 0) derivative.push_back(0);

    // Chien search over the shortened length, Forney with first root alpha^0
    corrected = received;
    roots = 0;
    for (int j = 0; j < length; j++) begin
      x_inv = gf_pow(-(length - 1 - j));
      if (poly_eval(lambda, x_inv) == 0) begin
        denominator = poly_eval(derivative, x_inv);
        if (denominator == 0) return 0;
        corrected[j] ^= gf_mul(
            gf_pow(length - 1 - j), gf_div(poly_eval(omega, x_inv), denominator)
        );
        roots++;
      end
    end
    if (roots != lambda_degree) return 0;

    // Accept only a codeword within 16 symbols
    syndromes = rs_syndromes(corrected);
    foreach (syndromes[i]) if (syndromes[i] != 0) return 0;
    foreach (corrected[j]) if (corrected[j] != received[j]) symbols_corrected++;
    if (symbols_corrected > CorrectLimit) begin
      symbols_corrected = 0;
      return 0;
    end
    words = symbols_to_words(corrected);
    return 1;
  endfunction

  // e(x) = c * prod_{j=1..31} (x + alpha^j) with e(1) = 1, whose only non-zero syndrome is S0 = 1
  function automatic sym_q_t lone_syndrome_error();
    sym_t poly  [$] = '{8'd1};
    sym_t scale;
    gf_init();
    for (int j = 1; j < ParitySymbols; j++) poly = poly_mul(poly, '{gf_pow(j), 8'd1});
    scale = gf_inv(poly_eval(poly, 8'd1));
    foreach (poly[i]) poly[i] = gf_mul(poly[i], scale);
    return poly;
  endfunction

  // Error of 32 symbols from the lowest degree given, with the syndromes asked for. Each non-zero
  // S_i is reached through the Lagrange basis polynomial that is 1 at alpha^i and 0 at the others.
  function automatic sym_q_t error_for_syndromes(sym_t syndromes[$], int lowest_degree);
    sym_t error[$];
    sym_t basis[$];
    sym_t target, norm;
    gf_init();
    repeat (ParitySymbols) error.push_back(0);
    foreach (syndromes[i]) begin
      if (syndromes[i] == 0) continue;
      basis = '{8'd1};
      norm  = 1;
      for (int j = 0; j < ParitySymbols; j++) begin
        if (j == i) continue;
        basis = poly_mul(basis, '{gf_pow(j), 8'd1});
        norm  = gf_mul(norm, gf_pow(i) ^ gf_pow(j));
      end
      // x^p moves every evaluation by alpha^(i p), so undo it here
      target = gf_div(gf_mul(syndromes[i], gf_pow(-i * lowest_degree)), norm);
      foreach (basis[k]) error[k] ^= gf_mul(basis[k], target);
    end
    return error;
  endfunction

  // HEC: BCH remainder of the upper bits times x^12 in bits 12:1, even parity in bit 0
  function automatic logic [11:0] bch_remainder(logic [63:0] bits, int width);
    logic [12:0] remainder = 0;
    for (int i = width - 1; i >= 0; i--) begin
      remainder = {remainder[11:0], 1'b0};
      if (remainder[12] ^ bits[i]) remainder ^= 13'(HecGenerator);
      remainder[12] = 0;
    end
    return remainder[11:0];
  endfunction

  // Header of width 32 or 64 with its HEC filled in
  function automatic logic [63:0] hec_encode(logic [63:0] header, int width);
    logic [63:0] result = header;
    result[12:0] = {bch_remainder(header >> 13, width - 13), 1'b0};
    result[0] = ^result;
    return result;
  endfunction

  // Zero for a valid header; linear in the header
  function automatic logic [12:0] hec_syndrome(logic [63:0] header, int width);
    logic [63:0] masked = header;
    if (width < 64) masked &= (64'd1 << width) - 1;
    return {bch_remainder(masked >> 13, width - 13) ^ masked[12:1], ^masked};
  endfunction

  // Brute-force decoder: the header, then every one-bit and every two-bit flip, and the unique
  // valid word at the smallest distance wins. Flips are tried through the syndrome, which is
  // linear, so each candidate costs one compare.
  function automatic bit hec_decode(logic [63:0] header, int width, output logic [63:0] corrected,
                                    output int flipped);
    logic [12:0] syndrome = hec_syndrome(header, width);
    logic [12:0] single[64];
    int found, first, second;
    corrected = header;
    flipped   = 0;
    if (syndrome == 0) return 1;

    for (int i = 0; i < width; i++) single[i] = hec_syndrome(64'd1 << i, width);
    found = 0;
    for (int i = 0; i < width; i++)
    if (single[i] == syndrome) begin
      found++;
      first = i;
    end
    if (found == 1) begin
      corrected = header ^ (64'd1 << first);
      flipped   = 1;
      return 1;
    end
    if (found > 1) return 0;

    for (int i = 0; i < width; i++)
    for (int j = i + 1; j < width; j++)
    if ((single[i] ^ single[j]) == syndrome) begin
      found++;
      first  = i;
      second = j;
    end
    if (found != 1) return 0;
    corrected = header ^ (64'd1 << first) ^ (64'd1 << second);
    flipped   = 2;
    return 1;
  endfunction

  // CRC-8 of the DBRu word, MSB first from zero
  function automatic logic [7:0] crc8(logic [23:0] bufocc);
    logic [7:0] crc = 0;
    for (int i = 23; i >= 0; i--) begin
      if (crc[7] ^ bufocc[i]) crc = {crc[6:0], 1'b0} ^ 8'(Crc8Generator);
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [31:0] dbru_word(logic [23:0] bufocc);
    return {bufocc, crc8(bufocc)};
  endfunction

  function automatic int popcount32(logic [31:0] value);
    int count = 0;
    for (int i = 0; i < 32; i++) count += value[i];
    return count;
  endfunction

endpackage
