#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "clb_model.h"
#include "clb_phase_shifter_table.h"
#include "clb_ring_table.h"

static int failures;
static int checks;

static void check(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("FAIL %s\n", what);
  }
}

static unsigned long long random_state = 0x2545F4914F6CDD1DULL;

static unsigned long long random64(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

/* register access shorthands */
static int reg_write(int master, int addr, unsigned data) {
  unsigned rdata;
  return clb_model_access(master, 1, addr, data, 0xF, &rdata);
}

static unsigned reg_read(int addr) {
  unsigned rdata = 0;
  clb_model_access(CLB_MODEL_MASTER_APB, 0, addr, 0, 0, &rdata);
  return rdata;
}

/* bitwise reference steps written from the equations */
static const int ring_source[5] = {3, 5, 11, 13, 7};
static const int ring_destination[5] = {14, 26, 38, 50, 63};

static unsigned long long ring_reference(unsigned long long r, unsigned word, int channels,
                                         int inject) {
  int f[64] = {0};
  int j[64] = {0};
  unsigned long long next = 0;
  int i, k;
  for (i = 0; i < 5; i++) f[ring_destination[i]] = (int)(r >> ring_source[i]) & 1;
  for (k = 0; inject && k < channels; k++) {
    int bit = (word >> k) & 1;
    j[(32 / channels) * k + 1] ^= bit;
    j[(32 / channels) * k + 33] ^= bit;
  }
  for (i = 0; i < 64; i++) {
    int value = ((int)(r >> ((i + 63) % 64)) & 1) ^ f[i] ^ j[i];
    next |= (unsigned long long)value << i;
  }
  return next;
}

static unsigned long long misr_reference(unsigned long long m, unsigned word, int channels) {
  static const int taps[] = {11, 14, 19, 35, 51};
  int v[64] = {0};
  int e[64] = {0};
  unsigned long long next = 0;
  int i, k;
  for (i = 0; i < 5; i++) v[taps[i]] = 1;
  for (k = 0; k < channels; k++) e[(64 / channels) * k + 32 / channels] = (word >> k) & 1;
  for (i = 0; i < 64; i++) {
    int m63 = (int)(m >> 63) & 1;
    int value = i == 0 ? m63 : ((int)(m >> (i - 1)) & 1) ^ (v[i] & m63);
    next |= (unsigned long long)(value ^ e[i]) << i;
  }
  return next;
}

/* 64 by 64 matrices over gf(2), column i is the image of bit i */
typedef struct {
  unsigned long long column[64];
} matrix;

static unsigned long long matrix_apply(const matrix *a, unsigned long long v) {
  unsigned long long result = 0;
  int i;
  for (i = 0; i < 64; i++) {
    if ((v >> i) & 1ULL) result ^= a->column[i];
  }
  return result;
}

static matrix matrix_multiply(const matrix *a, const matrix *b) {
  matrix result;
  int i;
  for (i = 0; i < 64; i++) result.column[i] = matrix_apply(a, b->column[i]);
  return result;
}

static matrix matrix_power(const matrix *a, unsigned long long exponent) {
  matrix result;
  matrix base = *a;
  int i;
  for (i = 0; i < 64; i++) result.column[i] = 1ULL << i;
  while (exponent) {
    if (exponent & 1ULL) result = matrix_multiply(&result, &base);
    base = matrix_multiply(&base, &base);
    exponent >>= 1;
  }
  return result;
}

static int matrix_identity(const matrix *a) {
  int i;
  for (i = 0; i < 64; i++) {
    if (a->column[i] != 1ULL << i) return 0;
  }
  return 1;
}

static int step_order_maximal(int misr) {
  static const unsigned long long factors[] = {3ULL, 5ULL, 17ULL, 257ULL, 641ULL, 65537ULL,
                                               6700417ULL};
  unsigned long long order = 0xFFFFFFFFFFFFFFFFULL;
  matrix step;
  matrix power;
  int i;
  for (i = 0; i < 64; i++)
    step.column[i] = misr ? clb_model_misr_step(1ULL << i, 0, 8)
                          : clb_model_ring_step(1ULL << i, 0, 8, 0);
  power = matrix_power(&step, order);
  if (!matrix_identity(&power)) return 0;
  for (i = 0; i < 7; i++) {
    power = matrix_power(&step, order / factors[i]);
    if (matrix_identity(&power)) return 0;
  }
  return 1;
}

static int ring_table_as_specified(void) {
  int i, k;
  if (CLB_RING_FEEDBACK_COUNT != 5) return 0;
  for (i = 0; i < 5; i++) {
    if (clb_ring_feedback[i][0] != ring_source[i] || clb_ring_feedback[i][1] != ring_destination[i])
      return 0;
  }
  for (k = 0; k < CLB_RING_LARGE_CHANNELS; k++) {
    if (clb_ring_large_injectors[k][0] != 4 * k + 1 || clb_ring_large_injectors[k][1] != 4 * k + 33)
      return 0;
  }
  for (k = 0; k < CLB_RING_SMALL_CHANNELS; k++) {
    if (clb_ring_small_injectors[k][0] != 8 * k + 1 || clb_ring_small_injectors[k][1] != 8 * k + 33)
      return 0;
  }
  return 1;
}

/* stage 0 of the free-running ring obeys the recurrence of its characteristic polynomial */
static int ring_recurrence(void) {
  static const int terms[] = {55, 36, 26, 20, 10, 0};
  unsigned char bits[2064];
  unsigned long long r = 0x0123456789ABCDEFULL;
  int t, i;
  for (t = 0; t < 2064; t++) {
    bits[t] = (unsigned char)(r & 1ULL);
    r = clb_model_ring_step(r, 0, 8, 0);
  }
  for (t = 0; t + 64 < 2064; t++) {
    int value = 0;
    for (i = 0; i < 6; i++) value ^= bits[t + terms[i]];
    if (value != bits[t + 64]) return 0;
  }
  return 1;
}

static void test_steps(void) {
  int i, n;
  unsigned q;

  check(clb_model_ring_step(1ULL << 63, 0, 8, 0) == 1ULL, "ring closes from stage 63 to 0");
  check(clb_model_ring_step(1ULL << 3, 0, 8, 0) == 0x4010ULL, "ring connection 3 to 14");
  check(clb_model_ring_step(1ULL << 7, 0, 8, 0) == 0x8000000000000100ULL,
        "ring connection 7 to 63");
  check(ring_table_as_specified(), "ring table header as specified");
  check(ring_recurrence(), "stage 0 follows the ring polynomial");
  check(clb_model_ring_step(0, 0x01, 8, 1) == 0x0000000200000002ULL, "ring injector channel 0");
  check(clb_model_ring_step(0, 0x02, 8, 1) == 0x0000002000000020ULL, "ring injector channel 1");
  check(clb_model_ring_step(0, 0x08, 4, 1) == 0x0200000002000000ULL, "ring injector small");
  check(clb_model_ring_step(0, 0xFF, 8, 0) == 0, "ring injection off");
  check(clb_model_misr_step(1ULL << 63, 0, 8) == 0x0008000800084801ULL, "misr feedback");
  check(clb_model_misr_step(0, 0x01, 8) == 0x10ULL, "misr stage of channel 0");
  check(clb_model_misr_step(0, 0x80, 8) == 1ULL << 60, "misr stage of channel 7");
  check(clb_model_misr_step(0, 0x02, 4) == 1ULL << 24, "misr stage small");

  for (i = 0; i < 2000; i++) {
    unsigned long long r = random64();
    unsigned word = (unsigned)random64();
    int channels = (i & 1) ? 8 : 4;
    unsigned mask = (1u << channels) - 1u;
    if (clb_model_ring_step(r, word & mask, channels, 1) !=
        ring_reference(r, word & mask, channels, 1)) {
      check(0, "ring step against bitwise reference");
      break;
    }
    if (clb_model_misr_step(r, word & mask, channels) != misr_reference(r, word & mask, channels)) {
      check(0, "misr step against bitwise reference");
      break;
    }
  }

  check(step_order_maximal(0), "ring generator period 2^64-1");
  check(step_order_maximal(1), "misr period 2^64-1");

  q = 1;
  n = 0;
  do {
    q = clb_model_toggle_step(q);
    n++;
  } while (q != 1 && n < 70000);
  check(n == 65535, "toggle lfsr period 65535");
  check(clb_model_toggle_step(0x8000) == 0x002D, "toggle lfsr feedback");
}

static void setup_lbist(int length, int patterns, int settle, int window, unsigned capture_cfg,
                        unsigned pulse_cfg, unsigned toggle_cfg, unsigned long long seed) {
  reg_write(CLB_MODEL_MASTER_APB, 0x003, 0x2);
  clb_model_set_test_active(1);
  reg_write(CLB_MODEL_MASTER_APB, 0x006, (unsigned)length | ((unsigned)settle << 16));
  reg_write(CLB_MODEL_MASTER_APB, 0x007, (unsigned)patterns);
  reg_write(CLB_MODEL_MASTER_APB, 0x008, (unsigned)window | capture_cfg);
  reg_write(CLB_MODEL_MASTER_APB, 0x009, pulse_cfg);
  reg_write(CLB_MODEL_MASTER_APB, 0x00A, toggle_cfg);
  reg_write(CLB_MODEL_MASTER_APB, 0x00C, (unsigned)seed);
  reg_write(CLB_MODEL_MASTER_APB, 0x00D, (unsigned)(seed >> 32));
}

/* test mode handshake rules of the register file */
static void test_mode_changes(void) {
  unsigned rdata;
  setup_lbist(8, 2, 1, 10, 0x00010000u, 0, 0, 1);
  reg_write(1, 0x003, 0x0);
  check(clb_model_mode_change_open(), "leaving test mode opens a change");
  clb_model_mode_change_closed();
  clb_model_set_test_active(1);
  check(reg_write(1, 0x002, 1) == 1 && (reg_read(0x005) & 0x100u), "start needs TEST_MODE");
  reg_write(1, 0x005, 0x100);

  check(reg_write(0, 0x003, 0x2) == 0 && !(reg_read(0x005) & 0x10u), "enter test mode");
  check(reg_write(1, 0x003, 0x0) == 1 && reg_read(0x003) == 0x2u, "ctrl refused while open");
  check(reg_write(0, 0x003, 0x2) == 1, "same value refused while open");
  check(clb_model_access(1, 1, 0x003, 0, 0xE, &rdata) == 0, "ctrl without byte 0 while open");
  check(reg_write(1, 0x002, 1) == 1 && (reg_read(0x005) & 0x100u), "start refused while open");
  reg_write(1, 0x005, 0x100);
  clb_model_set_test_active(1);
  check(!clb_model_mode_change_open() && (reg_read(0x005) & 0x10u), "test active closes");
  check(reg_write(1, 0x003, 0x3) == 0 && !clb_model_mode_change_open(), "mode alone");
  check(reg_write(1, 0x003, 0x2) == 0, "mode back");

  check(reg_write(1, 0x003, 0x0) == 0 && !(reg_read(0x005) & 0x10u), "test active clears");
  check(reg_write(1, 0x002, 1) == 1 && (reg_read(0x005) & 0x100u), "start after leaving");
  check(reg_write(0, 0x003, 0x2) == 1, "enter refused while leaving");
  clb_model_mode_change_closed();
  check(reg_write(0, 0x003, 0x2) == 0, "enter after leaving closed");
  clb_model_set_test_active(1);
  reg_write(1, 0x005, 0xFFFFFFFFu);
  check(reg_read(0x005) == 0x10u, "status after the mode changes");
}

static void test_registers(void) {
  unsigned rdata;
  clb_model_init(512, 8, 8, 16, 32);

  check(reg_read(0x000) == 0x20100808u, "ID large");
  check(reg_read(0x001) == 0x10000200u, "ID_CHAINS large");
  check(clb_model_access(1, 0, 0x00B, 0, 0, &rdata) == 1 && rdata == 0, "unmapped read");
  check(clb_model_access(1, 1, 0x050, 1, 0xF, &rdata) == 1, "unmapped mask word");
  check(clb_model_access(1, 1, 0x04F, 0xFFFFFFFFu, 0xF, &rdata) == 0, "last mask word");
  check(reg_write(1, 0x000, 1) == 1, "write to ID refused");
  check(reg_write(1, 0x010, 1) == 1, "write to SIGNATURE refused");

  check(clb_model_access(1, 1, 0x006, 0xFFFFFFFFu, 0x5, &rdata) == 0, "strobed write");
  check(reg_read(0x006) == 0x001F00FFu, "strobes and reserved bits");
  check(clb_model_access(0, 1, 0x006, 0xFFFFFFFFu, 0x0, &rdata) == 0, "tap write");
  check(reg_read(0x006) == 0xFF1F1FFFu, "tap writes every byte");
  reg_write(1, 0x009, 0xFFFFFFFFu);
  check(reg_read(0x009) == 0xFFFFu, "pulse fields of the build");
  reg_write(1, 0x008, 0xFFFFFFFFu);
  check(reg_read(0x008) == 0x00FF1FFFu, "capture fields");
  reg_write(1, 0x00A, 0xFFFFFFFFu);
  check(reg_read(0x00A) == 0xFFFF0071u, "toggle fields");

  check(reg_write(1, 0x002, 1) == 1, "start without test active refused");
  check(reg_read(0x005) == 0x100u, "config error set");
  check(reg_write(1, 0x005, 0x100) == 0 && reg_read(0x005) == 0, "config error w1c");
  test_mode_changes();

  setup_lbist(8, 2, 1, 10, 0x00010000u, 0, 0, 1);
  reg_write(1, 0x00A, 0x00000041u);
  check(reg_write(1, 0x002, 1) == 1, "start with weight 4 and seed 0 refused");
  reg_write(1, 0x00A, 0x00000051u);
  check(reg_write(1, 0x002, 1) == 1, "start with weight 5 refused");
  reg_write(1, 0x00A, 0x00000001u);
  reg_write(1, 0x006, 4097);
  check(reg_write(1, 0x002, 1) == 1, "start with length 4097 refused");
  reg_write(1, 0x006, 8);
  reg_write(1, 0x005, 0xFFFFFFFFu);

  check(clb_model_access(1, 1, 0x002, 1, 0xE, &rdata) == 0 && !(reg_read(0x005) & 1),
        "start without its strobe does nothing");
  check(reg_write(1, 0x002, 1) == 0, "start accepted");
  check((reg_read(0x005) & 1) == 1, "busy after start");
  check(reg_read(0x002) == 0, "command reads 0");
  check(reg_write(1, 0x002, 1) == 1 && !(reg_read(0x005) & 0x100), "start while busy refused");
  check(clb_model_access(1, 1, 0x003, 0, 0x0, &rdata) == 1, "locked while busy, no strobes");
  check(reg_write(0, 0x040, 1) == 1 && reg_read(0x040) == 0, "mask locked while busy");
  check(reg_write(1, 0x004, 1) == 0 && reg_read(0x004) == 1, "irq enable while busy");
  check(clb_model_reg_known(0x010) == 0 && clb_model_reg_known(0x013) == 0,
        "signature and cycles unknown while busy");
  clb_model_clock_fault(3);
  check((reg_read(0x005) & 0x00FF0200u) == 0x00080200u, "clock fault");
  reg_write(1, 0x005, 0x00080000u);
  check((reg_read(0x005) & 0x00FF0200u) == 0x200u, "domain fault w1c per bit");

  check(reg_write(1, 0x002, 3) == 0, "stop with start");
  check(clb_model_reg_known_mask(0x005) == 0xFFFFFFFEu, "busy unknown after stop");
  clb_model_run_idle();
  check((reg_read(0x005) & 0xF) == 0, "stopped run has no result");
  check(clb_model_reg_known(0x012) == 0, "pattern index unknown after stop");
  check(reg_write(1, 0x002, 2) == 0, "stop while idle");

  check(reg_write(1, 0x002, 1) == 0, "second start");
  clb_model_capture_timeout();
  check((reg_read(0x005) & 0x40F) == 0x40Au, "timeout sets done and fail");

  clb_model_engine_reset();
  check(reg_read(0x006) == 0 && reg_read(0x005) == 0 && reg_read(0x004) == 0, "engine reset");
  check(clb_model_reg_known(0x010) == 1, "signature known after reset");
}

/* START against the specification's configuration rules, at both sides of every edge */
struct start_case {
  unsigned chain_cfg;
  unsigned pattern_count;
  unsigned toggle_cfg;
  unsigned seed_lo;
  unsigned seed_hi;
  int valid;
  const char *what;
};

static void check_start(int compressed, const struct start_case *c) {
  char text[160];
  int refused;
  reg_write(1, 0x006, c->chain_cfg);
  reg_write(1, 0x007, c->pattern_count);
  reg_write(1, 0x00A, c->toggle_cfg);
  reg_write(1, 0x00C, c->seed_lo);
  reg_write(1, 0x00D, c->seed_hi);
  refused = reg_write(1, 0x002, 1);
  snprintf(text, sizeof text, "%s start, %s: %s", compressed ? "compressed" : "lbist", c->what,
           c->valid ? "accepted" : "refused");
  check(refused == !c->valid && ((reg_read(0x005) >> 8) & 1u) == (unsigned)refused &&
            (reg_read(0x005) & 1u) == (unsigned)!refused,
        text);
  if (!refused) {
    reg_write(1, 0x002, 2);
    clb_model_run_idle();
  }
  reg_write(1, 0x005, 0x100);
}

static void test_start_rules(int chains, int channels, int code_cycles) {
  /* enable, weight, toggle seed set, valid */
  static const int toggle_rows[][4] = {
      {0, 0, 0, 1}, {0, 0, 1, 1}, {0, 1, 0, 1}, {0, 1, 1, 1}, {0, 2, 0, 1}, {0, 2, 1, 1},
      {0, 3, 0, 1}, {0, 3, 1, 1}, {0, 4, 0, 1}, {0, 4, 1, 1}, {0, 5, 0, 0}, {0, 5, 1, 0},
      {1, 0, 0, 1}, {1, 0, 1, 1}, {1, 1, 0, 0}, {1, 1, 1, 1}, {1, 2, 0, 0}, {1, 2, 1, 1},
      {1, 3, 0, 0}, {1, 3, 1, 1}, {1, 4, 0, 0}, {1, 4, 1, 1}, {1, 5, 0, 0}, {1, 5, 1, 0},
      {0, 6, 0, 0}, {0, 6, 1, 0}, {0, 7, 0, 0}, {0, 7, 1, 0}, {1, 6, 0, 0}, {1, 6, 1, 0},
      {1, 7, 0, 0}, {1, 7, 1, 0}};
  const unsigned settle = 2u << 16;
  const unsigned code = (unsigned)code_cycles << 24;
  int compressed;
  int i;

  clb_model_init(chains, channels, 4, 8, 16);
  for (compressed = 0; compressed < 2; compressed++) {
    const unsigned init = compressed ? code : 0;
    const struct start_case lbist_edges[] = {
        {settle | 0, 2, 0, 1, 0, 0, "length 0"},
        {settle | 1, 2, 0, 1, 0, 1, "length 1"},
        {settle | 4096, 2, 0, 1, 0, 1, "length 4096"},
        {settle | 4097, 2, 0, 1, 0, 0, "length 4097"},
        {settle | 8191, 2, 0, 1, 0, 0, "length 8191"},
        {settle | 8, 0, 0, 1, 0, 0, "pattern count 0"},
        {settle | 8, 1, 0, 1, 0, 1, "pattern count 1"},
        {settle | 8, 0xFFFFFFu, 0, 1, 0, 1, "pattern count 0xFFFFFF"},
        {settle | 8, 2, 0, 0, 0, 0, "seed 0"},
        {settle | 8, 2, 0, 0, 0x80000000u, 1, "seed bit 63 only"},
        {settle | 8, 2, 0, 0x80000000u, 0, 1, "seed bit 31 only"},
        {settle | 8, 2, 0, 0x00000001u, 0, 1, "seed low half only"},
        {settle | 8 | (unsigned)(code_cycles - 1) << 24, 2, 0, 1, 0, 1, "init below the code"}};
    const struct start_case compressed_edges[] = {
        {settle | 8, 2, 0, 1, 0, 0, "init 0"},
        {settle | 8 | (unsigned)(code_cycles - 1) << 24, 2, 0, 1, 0, 0, "init below the code"},
        {settle | 8 | code, 2, 0, 1, 0, 1, "init at the code"},
        {settle | 8 | 255u << 24, 2, 0, 1, 0, 1, "init 255"},
        {settle | 0 | code, 0, 0, 0, 0, 1, "length, pattern count and seed 0"},
        {settle | 4097 | code, 2, 0, 1, 0, 1, "length 4097"}};
    const struct start_case *edges = compressed ? compressed_edges : lbist_edges;
    int num_edges = compressed ? 6 : 13;
    struct start_case c = {settle | 8 | init, 2, 0, 1, 0, 1, "base"};

    clb_model_engine_reset();
    reg_write(1, 0x008, 2000u | 0x000F0000u);
    reg_write(1, 0x003, (unsigned)compressed);
    c.valid = 0;
    c.what = "test mode clear";
    check_start(compressed, &c);
    reg_write(1, 0x003, 0x2u | (unsigned)compressed);
    clb_model_set_test_active(1);

    for (i = 0; i < (int)(sizeof toggle_rows / sizeof toggle_rows[0]); i++) {
      char what[64];
      const int *row = toggle_rows[i];
      snprintf(what, sizeof what, "toggle enable %d weight %d seed %s", row[0], row[1],
               row[2] ? "set" : "0");
      c.toggle_cfg = (unsigned)row[0] | (unsigned)row[1] << 4 | (row[2] ? 0x80000000u : 0);
      c.valid = row[3];
      c.what = what;
      check_start(compressed, &c);
    }
    for (i = 0; i < num_edges; i++) check_start(compressed, &edges[i]);
  }
}

static int run_cycles_formula(int length, int patterns, int settle, int window) {
  return 6 + settle + patterns * (length + 2 * settle + window) + length;
}

static void test_run_cycles(void) {
  static const int configs[][4] = {{1, 1, 0, 0}, {5, 3, 2, 20}, {100, 7, 31, 4095}, {4096, 2, 4, 64}};
  int i;
  clb_model_init(128, 4, 4, 8, 16);
  check(reg_read(0x000) == 0x10080404u, "ID small");
  for (i = 0; i < 4; i++) {
    const int *c = configs[i];
    clb_model_engine_reset();
    setup_lbist(c[0], c[1], c[2], c[3], 0x000F0000u, 0, 0, 0x123456789ULL);
    reg_write(1, 0x002, 1);
    clb_model_run_complete();
    check(clb_model_expected_run_cycles() == run_cycles_formula(c[0], c[1], c[2], c[3]),
          "run cycles formula");
    check(reg_read(0x013) == (unsigned)run_cycles_formula(c[0], c[1], c[2], c[3]),
          "RUN_CYCLES after done");
    check(reg_read(0x012) == (unsigned)c[1], "PATTERN_INDEX after done");
    check(clb_model_num_shifts() == (c[1] + 1) * c[0], "shift count");
  }
  check(6 + 2 + 3 * (5 + 4 + 20) + 5 == 100, "hand value of T");
}

/* independent lbist run: plain arrays, one flop per byte, no x sources */
static unsigned long long lbist_reference(int chains, int channels, int domains, int length,
                                          int patterns, unsigned capture_cfg, unsigned pulse_cfg,
                                          unsigned toggle_cfg, unsigned long long seed,
                                          const unsigned *mask, unsigned *first_chain_in) {
  const unsigned char(*taps)[3] =
      chains == 128 ? clb_phase_shifter_small_taps : clb_phase_shifter_large_taps;
  unsigned char *core = calloc((size_t)chains * length, 1);
  unsigned char *next = calloc((size_t)chains * length, 1);
  unsigned char ring[64], hold[64];
  unsigned q = toggle_cfg >> 16;
  unsigned weight = (toggle_cfg >> 4) & 7u;
  unsigned enabled = (capture_cfg >> 16) & ((1u << domains) - 1u);
  unsigned long long misr = 0;
  int p, k, c, i, d, g;

  for (i = 0; i < 64; i++) ring[i] = hold[i] = (unsigned char)((seed >> i) & 1u);
  for (p = 0; p <= patterns; p++) {
    for (k = 0; k < length; k++) {
      unsigned compacted = 0;
      unsigned char in[512];
      unsigned char old_ring[64];
      for (c = 0; c < chains; c++) in[c] = hold[taps[c][0]] ^ hold[taps[c][1]] ^ hold[taps[c][2]];
      if (p == 0 && k == 0)
        for (c = 0; c < chains; c++) first_chain_in[c / 32] |= (unsigned)in[c] << (c % 32);
      for (c = 0; c < chains; c++) {
        unsigned char out = core[c * length + length - 1];
        if (!((mask[c / 32] >> (c % 32)) & 1u)) compacted ^= (unsigned)out << (c % channels);
        for (i = length - 1; i > 0; i--) core[c * length + i] = core[c * length + i - 1];
        core[c * length] = in[c];
      }
      if (p > 0) misr = misr_reference(misr, compacted, channels);
      for (g = 0; g < 4; g++) {
        int update = 1;
        if (toggle_cfg & 1u) {
          unsigned j;
          for (j = 0; j < weight; j++) update &= (q >> (g + 4 * j)) & 1u;
        }
        if (update)
          for (i = 16 * g; i < 16 * g + 16; i++) hold[i] = ring[i];
      }
      memcpy(old_ring, ring, sizeof(ring));
      for (i = 0; i < 64; i++) ring[i] = old_ring[(i + 63) % 64];
      for (i = 0; i < 5; i++) ring[ring_destination[i]] ^= old_ring[ring_source[i]];
      q = ((q << 1) & 0xFFFFu) ^ ((q & 0x8000u) ? 0x2Du : 0u);
    }
    if (p == patterns) break;
    for (d = 0; d < domains; d++) {
      int pulses = (int)((pulse_cfg >> (2 * d)) & 3u) + 1;
      int captures;
      if (capture_cfg & (1u << 12)) {
        int m = 0, position, e;
        for (e = 0; e < domains; e++) m += (enabled >> e) & 1u;
        captures = 0;
        if (m > 0) {
          position = p % m;
          for (e = 0; e < domains; e++) {
            if ((enabled >> e) & 1u) {
              if (position == 0) {
                captures = e == d;
                break;
              }
              position--;
            }
          }
        }
      } else {
        captures = (enabled >> d) & 1u;
      }
      while (captures && pulses--) {
        memcpy(next, core, (size_t)chains * length);
        for (c = d; c < chains; c += domains) {
          int n = (c + 1) % chains;
          for (i = 0; i < length; i++)
            next[c * length + i] =
                core[c * length + i] ^
                (core[c * length + (i + 1) % length] & (core[n * length + i] ^ 1u));
        }
        memcpy(core, next, (size_t)chains * length);
      }
    }
  }
  free(core);
  free(next);
  return misr;
}

static void test_lbist_against_reference(void) {
  static const struct {
    int chains, channels, domains, length, patterns;
    unsigned capture_cfg, pulse_cfg, toggle_cfg;
  } cases[] = {
      {128, 4, 4, 23, 4, 0x000F0000u, 0x000000E4u, 0x00000000u},
      {128, 4, 4, 17, 6, 0x000D1000u, 0x0000001Bu, 0xACE10031u},
      {512, 8, 8, 9, 3, 0x00A50000u, 0x0000F00Fu, 0x5A5A0021u},
      {512, 8, 8, 31, 5, 0x00FF1000u, 0x0000E4E4u, 0x13570041u},
  };
  int i, w;
  for (i = 0; i < 4; i++) {
    unsigned mask[16] = {0};
    unsigned first[16] = {0};
    unsigned long long seed = random64() | 1ULL;
    unsigned long long expected;
    svBitVecVal value[16];
    char name[64];
    clb_model_init(cases[i].chains, cases[i].channels, cases[i].domains, 16, 32);
    setup_lbist(cases[i].length, cases[i].patterns, 3, 50, cases[i].capture_cfg,
                cases[i].pulse_cfg, cases[i].toggle_cfg, seed);
    for (w = 0; w < cases[i].chains / 32; w++) {
      mask[w] = (i & 1) ? (unsigned)random64() & (unsigned)random64() : 0;
      reg_write(0, 0x040 + w, mask[w]);
    }
    expected = lbist_reference(cases[i].chains, cases[i].channels, cases[i].domains,
                               cases[i].length, cases[i].patterns, cases[i].capture_cfg,
                               cases[i].pulse_cfg, cases[i].toggle_cfg, seed, mask, first);
    reg_write(1, 0x00E, (unsigned)expected);
    reg_write(1, 0x00F, (unsigned)(expected >> 32));
    check(reg_write(1, 0x002, 1) == 0, "lbist start");
    snprintf(name, sizeof(name), "lbist signature case %d", i);
    check(clb_model_signature_known() && clb_model_expected_signature() == expected, name);
    clb_model_chain_in(0, value);
    check(memcmp(value, first, sizeof(first)) == 0, "first chain_in vector");
    clb_model_run_complete();
    check((reg_read(0x005) & 0xF) == 0x6u, "pass after matching expect");
    check(((unsigned long long)reg_read(0x011) << 32 | reg_read(0x010)) == expected,
          "SIGNATURE register");
  }

  clb_model_init(128, 4, 4, 8, 16);
  setup_lbist(10, 2, 0, 8, 0x00010000u, 0, 0, 99);
  clb_model_core_set_x(0, 1);
  reg_write(1, 0x002, 1);
  check(!clb_model_signature_known(), "x source reaches the misr");
  clb_model_run_complete();
  check(clb_model_reg_known_mask(0x005) == ~0xCu, "result unknown with x");
  clb_model_engine_reset();
  setup_lbist(10, 2, 0, 8, 0x00010000u, 0, 0, 99);
  reg_write(1, 0x040, 1);
  reg_write(1, 0x002, 1);
  check(clb_model_signature_known(), "masked x source");
  check(clb_model_capture_domains(0) == 1, "capture domains");
}

static void test_rotate(void) {
  clb_model_init(512, 8, 8, 16, 32);
  setup_lbist(4, 3, 0, 8, 0x00521000u, 0, 0, 5);
  check(clb_model_capture_domains(0) == 0x02 && clb_model_capture_domains(1) == 0x10 &&
            clb_model_capture_domains(2) == 0x40 && clb_model_capture_domains(3) == 0x02,
        "rotate order");
  reg_write(1, 0x008, 0x00001000u);
  check(clb_model_capture_domains(1) == 0, "rotate with no domain");
}

static void setup_compressed(int length, int init_cycles, unsigned toggle_cfg) {
  clb_model_engine_reset();
  reg_write(1, 0x003, 0x3);
  clb_model_set_test_active(1);
  reg_write(1, 0x006, (unsigned)length | (2u << 16) | ((unsigned)init_cycles << 24));
  reg_write(1, 0x008, 40u | 0x000F0000u);
  reg_write(1, 0x00A, toggle_cfg);
}

static void test_mask_code(void) {
  enum { length = 12, init = 3, shifts = 12 };
  unsigned words[init + shifts];
  unsigned none[shifts], mask_one[shifts], observe_one[shifts], all[shifts];
  unsigned *results[] = {none, mask_one, observe_one, all};
  int chain = 77;
  int op, i, s, ok;

  clb_model_init(512, 8, 8, 16, 32);
  for (i = 0; i < init + shifts; i++) words[i] = (unsigned)random64() & 0xFFu;
  setup_compressed(length, 1, 0);
  check(reg_write(1, 0x002, 1) == 1, "init cycles under the code length refused");
  for (op = 0; op < 4; op++) {
    unsigned code = ((unsigned)op << 9) | (unsigned)chain;
    unsigned code_words[init];
    setup_compressed(length, init, 0);
    check(reg_write(1, 0x002, 1) == 0, "compressed start");
    check(clb_model_cs_pattern(init + shifts, words) == 0, "first load");
    for (s = 0; s < shifts; s++) check(clb_model_cs_scan_out(s) == 0, "first unload masked");

    /* a load of init cycles only carries the code and leaves the chains alone */
    memcpy(code_words, words, sizeof(code_words));
    code_words[init - 1] = code & 0xFFu;
    code_words[init - 2] = (code_words[init - 2] & ~7u) | (code >> 8);
    check(clb_model_cs_pattern(init, code_words) == 0, "code only load");
    check(clb_model_cs_num_shifts() == 0, "code only load has no shift");
    check(clb_model_cs_pattern(init + shifts, words) == 0, "third load");
    for (s = 0; s < shifts; s++) results[op][s] = clb_model_cs_scan_out(s);
  }
  ok = 1;
  for (s = 0; s < shifts; s++) {
    if ((none[s] ^ mask_one[s]) != observe_one[s]) ok = 0;
    if (observe_one[s] & ~(1u << (chain % 8))) ok = 0;
    if (all[s] != 0) ok = 0;
  }
  check(ok, "mask code decode");

  reg_write(1, 0x002, 2);
  check(clb_model_cs_pattern(init + shifts, words) == 1, "load after stop refused");
  clb_model_run_idle();
  check(clb_model_cs_pattern(init + shifts, words) == 1, "load without a run refused");
}

/* a pin that falls in the init cycles still runs them all, with the words driven while low */
static void test_short_load(void) {
  enum { length = 10, init = 4, shifts = 10 };
  unsigned words[init + shifts];
  unsigned code_words[init];
  unsigned full[shifts], early[shifts];
  int high, i, s, ok;

  clb_model_init(128, 4, 4, 8, 16);
  for (i = 0; i < init + shifts; i++) words[i] = (unsigned)random64() & 0xFu;
  for (i = 0; i < init; i++) code_words[i] = (unsigned)random64() & 0xFu;

  /* code MASK_ALL in the words after the fall */
  code_words[init - 1] = 0xFu;
  code_words[init - 2] = 0xFu;
  code_words[init - 3] = 0x1u;
  setup_compressed(length, init, 0);
  check(reg_write(1, 0x002, 1) == 0, "short load start");
  check(clb_model_cs_pattern(init + shifts, words) == 0, "short load first pattern");
  check(clb_model_cs_pattern(1, code_words) == 0, "load with one high cycle");
  check(clb_model_cs_num_shifts() == 0, "load with one high cycle has no shift");
  check(clb_model_cs_pattern(init + shifts, words) == 0, "load after the short one");
  ok = 1;
  for (s = 0; s < shifts; s++) ok &= clb_model_cs_scan_out(s) == 0;
  check(ok, "code from init words driven after the fall");

  /* the same code words give the same unload whatever the high time */
  code_words[init - 3] = 0x0u;
  code_words[init - 2] = 0x0u;
  code_words[init - 1] = 0x0u;
  for (high = 1; high <= init; high += init - 1) {
    setup_compressed(length, init, 0);
    check(reg_write(1, 0x002, 1) == 0, "short load restart");
    check(clb_model_cs_pattern(init + shifts, words) == 0, "short load base pattern");
    check(clb_model_cs_pattern(high, code_words) == 0, "code load");
    check(clb_model_cs_pattern(init + shifts, words) == 0, "unload after code load");
    for (s = 0; s < shifts; s++) (high == 1 ? early : full)[s] = clb_model_cs_scan_out(s);
  }
  ok = 1;
  for (s = 0; s < shifts; s++) ok &= early[s] == full[s];
  check(ok, "fall in the init cycles matches a load of init cycles only");
}

/* a stopped domain faults at its capture and ends the run */
static void test_stopped_domain(void) {
  enum { length = 8, init = 3, shifts = 8 };
  unsigned words[init + shifts];
  int i;

  clb_model_init(128, 4, 4, 8, 16);
  for (i = 0; i < init + shifts; i++) words[i] = (unsigned)random64() & 0xFu;
  for (i = 0; i < 3; i++) words[init - 1 - i] = 0;
  clb_model_domain_stopped(2, 1);
  setup_compressed(length, init, 0);
  check(reg_write(1, 0x002, 1) == 0, "stopped domain start");
  check(clb_model_cs_pattern(init + shifts, words) == 0, "stopped domain load");
  check((reg_read(0x005) & 0x00040200u) == 0x00040200u,
        "stopped domain sets CLOCK_ERROR and its fault");
  check(clb_model_reg_known_mask(0x005) == 0xFFFFFFFEu, "fault ends compressed scan as STOP");
  check(clb_model_cs_pattern(init + shifts, words) == 1, "load after the fault refused");
  clb_model_run_idle();
  check((reg_read(0x005) & 0xFu) == 0, "no result after the fault");

  setup_lbist(8, 3, 1, 40, 0x000F0000u, 0, 0, 77);
  reg_write(1, 0x005, 0xFFFFFFFFu);
  check(reg_write(1, 0x002, 1) == 0, "lbist start with a stopped domain");
  check(!clb_model_signature_known(), "signature unknown after a fault");
  clb_model_run_complete();
  check((reg_read(0x005) & 0x0004020Fu) == 0x0004020Au, "lbist fault ends with done and fail");
  check(clb_model_reg_known(0x010) == 0, "SIGNATURE unknown after a fault");
  clb_model_domain_stopped(2, 0);
}

static void test_encoder(int chains, int channels, unsigned toggle_cfg, int cares_wanted) {
  int length = 200;
  int init = chains == 512 ? 4 : 5;
  int shifts = 220;
  int num_words = init + shifts;
  int *care_chain = malloc(sizeof(int) * (size_t)cares_wanted);
  int *care_pos = malloc(sizeof(int) * (size_t)cares_wanted);
  int *care_value = malloc(sizeof(int) * (size_t)cares_wanted);
  unsigned *words = calloc((size_t)num_words, sizeof(unsigned));
  int code_width = chains == 512 ? 11 : 9;
  unsigned code;
  int i, ok, solved;

  clb_model_init(chains, channels, chains / 64, 8, 16);
  setup_compressed(length, init, toggle_cfg);
  for (i = 0; i < cares_wanted; i++) {
    care_chain[i] = (int)(random64() % (unsigned)chains);
    care_pos[i] = (int)(random64() % (unsigned)length);
    care_value[i] = (int)(random64() & 1u);
  }
  for (i = 1; i < cares_wanted; i++) {
    int j;
    for (j = 0; j < i; j++) {
      if (care_chain[j] == care_chain[i] && care_pos[j] == care_pos[i])
        care_value[i] = care_value[j];
    }
  }
  solved = clb_model_cs_encode(shifts, cares_wanted, care_chain, care_pos, care_value, words);
  if (!solved) printf("unsolved: %d chains, toggle %08x, %d cares\n", chains, toggle_cfg, cares_wanted);
  check(solved, "encoder solves a sparse cube");
  check(reg_write(1, 0x002, 1) == 0, "compressed start for encoder");
  check(clb_model_cs_pattern(num_words, words) == 0, "encoded load");
  ok = solved;
  for (i = 0; i < cares_wanted && ok; i++) {
    if (clb_model_cs_chain_bit(care_chain[i], care_pos[i]) != (unsigned)care_value[i]) ok = 0;
  }
  check(ok, "encoder round trip, every care bit loaded");
  code = 0;
  for (i = 0; i < code_width; i++)
    code |= ((words[init - 1 - i / channels] >> (i % channels)) & 1u) << i;
  check(code == 0, "encoded mask code is NONE");

  care_chain[0] = care_chain[1];
  care_pos[0] = care_pos[1];
  care_value[0] = care_value[1] ^ 1;
  check(clb_model_cs_encode(shifts, cares_wanted, care_chain, care_pos, care_value, words) == 0,
        "conflicting cube has no solution");
  free(care_chain);
  free(care_pos);
  free(care_value);
  free(words);
}

/* the load is linear in the channel bits, so the encoder's verdict is checked against the rank
 * of a matrix measured one channel bit at a time on the loading model */
static int solvable_reference(unsigned char *rows, int num_rows, int num_vars) {
  int width = num_vars + 1;
  int rank = 0;
  int column, i, j;
  for (column = 0; column < num_vars; column++) {
    int pivot = -1;
    for (i = rank; i < num_rows; i++) {
      if (rows[i * width + column]) {
        pivot = i;
        break;
      }
    }
    if (pivot < 0) continue;
    for (j = 0; j < width; j++) {
      unsigned char swap = rows[pivot * width + j];
      rows[pivot * width + j] = rows[rank * width + j];
      rows[rank * width + j] = swap;
    }
    for (i = 0; i < num_rows; i++) {
      if (i != rank && rows[i * width + column])
        for (j = 0; j < width; j++) rows[i * width + j] ^= rows[rank * width + j];
    }
    rank++;
  }
  for (i = rank; i < num_rows; i++) {
    if (rows[i * width + num_vars]) return 0;
  }
  return 1;
}

static void test_encoder_rank(unsigned toggle_cfg) {
  enum { chains = 128, channels = 4, init = 5, shifts = 60, length = 60, code_width = 9 };
  enum { num_words = init + shifts, num_vars = num_words * channels };
  static const int cube_sizes[] = {10, 30, 60, 90, 120, 180};
  unsigned char *content = malloc((size_t)num_vars * chains * length);
  unsigned words[num_words];
  int v, c, i, n, agree = 1, solvable_seen = 0, unsolvable_seen = 0;

  clb_model_init(chains, channels, 2, 8, 16);
  setup_compressed(length, init, toggle_cfg);
  reg_write(1, 0x002, 1);
  for (v = 0; v < num_vars; v++) {
    memset(words, 0, sizeof(words));
    words[v / channels] = 1u << (v % channels);
    clb_model_cs_pattern(num_words, words);
    for (c = 0; c < chains; c++)
      for (i = 0; i < length; i++)
        content[((size_t)v * chains + c) * length + i] = (unsigned char)clb_model_cs_chain_bit(c, i);
  }

  for (n = 0; n < 6; n++) {
    int cares = cube_sizes[n];
    int care_chain[180], care_pos[180], care_value[180];
    int num_rows = cares + code_width;
    unsigned char *rows = calloc((size_t)num_rows * (num_vars + 1), 1);
    int expected, solved;
    for (i = 0; i < cares; i++) {
      care_chain[i] = (int)(random64() % chains);
      care_pos[i] = (int)(random64() % length);
      care_value[i] = (int)(random64() & 1u);
      for (v = 0; v < num_vars; v++)
        rows[i * (num_vars + 1) + v] =
            content[((size_t)v * chains + care_chain[i]) * length + care_pos[i]];
      rows[i * (num_vars + 1) + num_vars] = (unsigned char)care_value[i];
    }
    for (i = 0; i < code_width; i++)
      rows[(cares + i) * (num_vars + 1) + (init - 1 - i / channels) * channels + i % channels] = 1;
    expected = solvable_reference(rows, num_rows, num_vars);
    solved = clb_model_cs_encode(shifts, cares, care_chain, care_pos, care_value, words);
    if (expected != solved) agree = 0;
    if (expected) solvable_seen = 1;
    else unsolvable_seen = 1;
    free(rows);
  }
  check(agree, "encoder verdict matches the measured rank");
  check(solvable_seen && unsolvable_seen, "rank check saw both verdicts");
  free(content);
}

/* core_in by the pin table, 16 pins and 8 lanes, so the boundary register is 72 cells */
static void boundary_window(unsigned inputs, svBitVecVal *window) {
  int length = 72;
  int i;
  memset(window, 0, sizeof(svBitVecVal) * (CLB_MODEL_DR_WINDOW / 32));
  for (i = 0; i < 16; i++) {
    int position = CLB_MODEL_DR_WINDOW - length + 3 * i;
    if ((inputs >> i) & 1u) window[position / 32] |= 1u << (position % 32);
  }
}

static void test_pin_states(void) {
  svBitVecVal window[CLB_MODEL_DR_WINDOW / 32];
  clb_model_init(128, 4, 4, 8, 16);
  check(reg_write(1, 0x003, 0x3) == 0, "pins: compressed-scan mode");
  clb_model_mode_change_closed();
  check(clb_model_pins_core_in_known() == 0, "pins: pads unknown until given");
  clb_model_pins_pad_in(0xA5C3u, 0xFFFFu);
  check(clb_model_pins_core_in() == 0xA5C3u && clb_model_pins_core_in_known() == 0xFFFFu,
        "pins: idcode follows pad_in");

  /* preload, then the isolating instructions */
  clb_model_pins_instruction(0x03);
  boundary_window(0x1234u, window);
  clb_model_pins_update_dr(window, 72);
  check(clb_model_pins_core_in() == 0xA5C3u, "pins: preload leaves pad_in");
  clb_model_pins_instruction(0x00);
  check(clb_model_pins_core_in() == 0x1234u, "pins: extest shows the preloaded cells");
  clb_model_pins_instruction(0x04);
  check(clb_model_pins_core_in() == 0x1234u, "pins: clamp shows the update stage");
  boundary_window(0xFFFFu, window);
  clb_model_pins_update_dr(window, 72);
  check(clb_model_pins_core_in() == 0x1234u, "pins: clamp selects no boundary register");
  clb_model_pins_instruction(0x05);
  check(clb_model_pins_core_in() == 0x1234u, "pins: highz shows the update stage");
  clb_model_pins_instruction(0x1F);
  check(clb_model_pins_core_in() == 0xA5C3u, "pins: bypass follows pad_in");
  clb_model_pins_instruction(0x15);
  check(clb_model_pins_core_in() == 0xA5C3u, "pins: unlisted opcode follows pad_in");
  clb_model_pins_instruction(0x07);
  boundary_window(0x8001u, window);
  clb_model_pins_update_dr(window, 100);
  check(clb_model_pins_core_in() == 0x8001u, "pins: longer scan keeps the last bits");
  clb_model_pins_update_dr(window, 30);
  check(clb_model_pins_core_in_known() == 0xC000u, "pins: short scan leaves cells unknown");

  /* lbist safe state forces 0 under every instruction */
  check(reg_write(1, 0x003, 0x2) == 0, "pins: lbist mode");
  check(clb_model_pins_core_in() == 0 && clb_model_pins_core_in_known() == 0xFFFFu,
        "pins: lbist forces 0");
  clb_model_pins_instruction(0x02);
  check(clb_model_pins_core_in() == 0, "pins: lbist forces 0 under sample");
  check(reg_write(1, 0x003, 0x0) == 0, "pins: functional mode");
  clb_model_mode_change_closed();
  check(clb_model_pins_core_in() == 0xA5C3u, "pins: test mode off follows pad_in");

  clb_model_pins_instruction(0x00);
  clb_model_pins_trst();
  check(clb_model_pins_core_in() == 0xA5C3u, "pins: trst selects idcode");
  clb_model_pins_instruction(0x00);
  check(clb_model_pins_core_in() == 0 && clb_model_pins_core_in_known() == 0xFFFFu,
        "pins: trst clears the update stages");
}

static void test_runtime(void) {
  clock_t begin = clock();
  double seconds;
  clb_model_init(512, 8, 8, 16, 32);
  setup_lbist(4096, 4, 4, 64, 0x00FF0000u, 0x0000FFFFu, 0x12340031u, 0xFEEDFACECAFEBEEFULL);
  check(reg_write(1, 0x002, 1) == 0, "full size start");
  seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
  check(seconds < 3.0, "full size run time");
  check(clb_model_num_shifts() == 5 * 4096, "full size shifts");
  printf("full size run (512 chains, L 4096, P 4) took %.2f s\n", seconds);

  reg_write(1, 0x002, 2);
  clb_model_run_idle();

  /* longest run, modelled only as far as the stored shifts */
  begin = clock();
  setup_lbist(8, 0xFFFFFF, 2, 2000, 0x00FF0000u, 0, 0x80000041u, 1);
  check(reg_write(1, 0x002, 1) == 0, "longest run start");
  seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
  check(seconds < 3.0, "longest run time");
  check(clb_model_num_shifts() == 8 << 24, "longest run shifts");
  check(clb_model_expected_run_cycles() == 0x7FFFFFFF, "longest run cycles saturate");
  check(clb_model_signature_known() == 0, "longest run signature unknown");
  reg_write(1, 0x002, 2);
  clb_model_run_idle();
  printf("longest run (512 chains, L 8, P 0xFFFFFF) took %.2f s to start\n", seconds);
}

int main(void) {
  test_steps();
  test_registers();
  test_start_rules(512, 8, 2);
  test_start_rules(128, 4, 3);
  test_run_cycles();
  test_lbist_against_reference();
  test_rotate();
  test_mask_code();
  test_short_load();
  test_stopped_domain();
  test_pin_states();
  test_encoder(512, 8, 0, 120);
  test_encoder(512, 8, 0x77770021u, 40);
  test_encoder(512, 8, 0x77770031u, 12);
  test_encoder(128, 4, 0, 60);
  test_encoder(128, 4, 0x00010011u, 40);
  test_encoder_rank(0);
  test_encoder_rank(0xBEEF0031u);
  test_runtime();
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
