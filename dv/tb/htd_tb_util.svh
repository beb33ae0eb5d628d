// -----------------------------------------------------------------------------
// htd_tb_util.svh : random source, CRC and descriptor rules
// -----------------------------------------------------------------------------

// -----------------------------------------------------------------------------
// Named seeds
// -----------------------------------------------------------------------------

// FNV-1a over the seed name, so a seed is known by its name in every log
function automatic longint unsigned seed_hash(string name);
  longint unsigned h = 64'hcbf2_9ce4_8422_2325;
  for (int i = 0; i < name.len(); i++) begin
    h = h ^ longint'(name[i]);
    h = h * 64'h0000_0100_0000_01b3;
  end
  return h;
endfunction

// xorshift64* stream, independent of the simulator's own generator
class htd_rng;
  longint unsigned state;

  function new(string name);
    state = seed_hash(name);
    if (state == 0) state = 64'h9e37_79b9_7f4a_7c15;
  endfunction

  function int unsigned next32();
    longint unsigned product;
    state   = state ^ (state >> 12);
    state   = state ^ (state << 25);
    state   = state ^ (state >> 27);
    product = state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  // uniform in lo to hi, both included
  function int range(int lo, int hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'(longint'(next32()) % span);
  endfunction

  function bit chance(int permille);
    return range(0, 999) < permille;
  endfunction

  function bit [95:0] next96();
    return {next32(), next32(), next32()};
  endfunction
endclass

// -----------------------------------------------------------------------------
// Descriptor rules
// -----------------------------------------------------------------------------

function automatic int ceil_div(int a, int b);
  return (a + b - 1) / b;
endfunction

function automatic int block_beats(int k);
  return 3 * ceil_div(k, 16) + 1;
endfunction

function automatic int block_words(int k);
  return ceil_div(k, 32);
endfunction

// SISO count of a block, 0 when none exists
function automatic int siso_count(int k);
  int p;
  p = 16;
  while (p >= 1) begin
    if (p <= build_p_max && k % p == 0 && (k / p) % 2 == 0 && k / p >= 32) return p;
    p = p / 2;
  end
  return 0;
endfunction

function automatic bit k_valid(int k);
  int p;
  if (k < 40 || k > build_p_max * build_l_max || k % 8 != 0) return 1'b0;
  p = siso_count(k);
  return p != 0 && k / p <= build_l_max;
endfunction

function automatic bit desc_valid(int k, int f1, int f2, int iter, int scale, bit esen,
                                  bit [23:0] poly);
  if (!k_valid(k)) return 1'b0;
  if (f1 % 2 == 0 || f2 % 2 == 1 || f1 >= k || f2 >= k) return 1'b0;
  if (iter == 0 || iter > ITER_MAX || scale == 0 || scale > SCALE_MAX) return 1'b0;
  if (build_early_stop && esen && !poly[0]) return 1'b0;
  return 1'b1;
endfunction

// QPP permutation test, written apart from the model as a cross-check
function automatic bit qpp_is_perm_sv(int k, int f1, int f2);
  bit              seen[];
  longint unsigned x;
  longint unsigned pi;
  seen = new[k];
  for (x = 0; x < longint'(k); x++) begin
    pi = (longint'(f1) * x + longint'(f2) * ((x * x) % longint'(k))) % longint'(k);
    if (seen[pi]) return 1'b0;
    seen[pi] = 1'b1;
  end
  return 1'b1;
endfunction

// -----------------------------------------------------------------------------
// CRC-24
// -----------------------------------------------------------------------------

// remainder of b(0) x^(K-1) + ... + b(K-1) modulo x^24 + poly
function automatic bit [23:0] crc24_remainder(const ref bit bits[$], input bit [23:0] poly);
  bit [23:0] rem;
  bit        top;
  rem = '0;
  foreach (bits[i]) begin
    top = rem[23];
    rem = {rem[22:0], bits[i]};
    if (top) rem = rem ^ poly;
  end
  return rem;
endfunction

// -----------------------------------------------------------------------------
// Status word
// -----------------------------------------------------------------------------

typedef struct packed {
  bit        reserved;
  bit [12:0] k;
  bit        framing;
  bit        crc_pass;
  bit        crc_checked;
  bit [1:0]  cause;
  bit [4:0]  halves;
  bit [7:0]  tag;
} status_t;

function automatic string status_str(status_t s);
  return $sformatf(
      "TAG=%0d HALVES=%0d CAUSE=%0d CRC_CHECKED=%0d CRC_PASS=%0d FRAMING=%0d K=%0d R=%0d",
      s.tag,
      s.halves,
      s.cause,
      s.crc_checked,
      s.crc_pass,
      s.framing,
      s.k,
      s.reserved
  );
endfunction

function automatic bit [31:0] build_value(bit compress, bit early_stop);
  bit [31:0] v;
  v        = '0;
  v[7:0]   = 8'(build_p_max);
  v[19:8]  = 12'(build_l_max);
  v[27:24] = 4'd8;
  v[28]    = compress;
  v[29]    = early_stop;
  return v;
endfunction
