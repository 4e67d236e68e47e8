#include <stdlib.h>
#include <string.h>

#include "clb_model.h"
#include "clb_phase_shifter_table.h"
#include "clb_ring_table.h"

#define RING_WIDTH 64
#define HOLD_GROUPS 4
#define GROUP_WIDTH 16
#define TOGGLE_WIDTH 16
#define MAX_CHAINS 512
#define MAX_IO 32
#define MAX_LANES 16
#define MAX_DOMAINS 8
#define MAX_CHAIN_LENGTH 4096
#define MAX_TOGGLE_WEIGHT 4
#define MAX_STORED_SHIFTS 262144
#define CHAIN_IN_WORDS (MAX_CHAINS / 32)

#define MISR_TAPS \
  ((1ULL << 51) | (1ULL << 35) | (1ULL << 19) | (1ULL << 14) | (1ULL << 11))
#define TOGGLE_TAPS ((1u << 5) | (1u << 3) | (1u << 2))

/* word addresses */
#define ADDR_ID 0x000
#define ADDR_ID_CHAINS 0x001
#define ADDR_COMMAND 0x002
#define ADDR_CTRL 0x003
#define ADDR_IRQ_ENABLE 0x004
#define ADDR_STATUS 0x005
#define ADDR_CHAIN_CFG 0x006
#define ADDR_PATTERN_COUNT 0x007
#define ADDR_CAPTURE_CFG 0x008
#define ADDR_PULSE_CFG 0x009
#define ADDR_TOGGLE_CFG 0x00A
#define ADDR_SEED_LO 0x00C
#define ADDR_SEED_HI 0x00D
#define ADDR_EXPECT_LO 0x00E
#define ADDR_EXPECT_HI 0x00F
#define ADDR_SIGNATURE_LO 0x010
#define ADDR_SIGNATURE_HI 0x011
#define ADDR_PATTERN_INDEX 0x012
#define ADDR_RUN_CYCLES 0x013
#define ADDR_MASK_BASE 0x040
#define WORD_ADDR_MASK 0x3FF

/* register fields */
#define COMMAND_START (1u << 0)
#define COMMAND_STOP (1u << 1)
#define CTRL_MODE (1u << 0)
#define CTRL_TEST_MODE (1u << 1)
#define STATUS_BUSY (1u << 0)
#define STATUS_DONE (1u << 1)
#define STATUS_PASS (1u << 2)
#define STATUS_FAIL (1u << 3)
#define STATUS_TEST_ACTIVE (1u << 4)
#define STATUS_CONFIG_ERROR (1u << 8)
#define STATUS_CLOCK_ERROR (1u << 9)
#define STATUS_CAPTURE_TIMEOUT (1u << 10)
#define STATUS_CAPTURE_OVERRUN (1u << 11)
#define STATUS_DOMAIN_FAULT_LSB 16
#define CHAIN_CFG_MASK 0xFF1F1FFFu
#define PATTERN_COUNT_MASK 0x00FFFFFFu
#define CAPTURE_CFG_MASK 0x00001FFFu
#define CAPTURE_CFG_ROTATE (1u << 12)
#define CAPTURE_CFG_DOMAIN_ENABLE_LSB 16
#define TOGGLE_CFG_MASK 0xFFFF0071u
#define TOGGLE_CFG_ENABLE (1u << 0)

/* instructions that decide what core_in shows */
#define OPCODE_EXTEST 0x00
#define OPCODE_IDCODE 0x01
#define OPCODE_SAMPLE 0x02
#define OPCODE_PRELOAD 0x03
#define OPCODE_CLAMP 0x04
#define OPCODE_HIGHZ 0x05
#define OPCODE_EXTEST_PULSE 0x06
#define OPCODE_EXTEST_TRAIN 0x07

#define MASK_OP_NONE 0
#define MASK_OP_MASK_ONE 1
#define MASK_OP_OBSERVE_ONE 2
#define MASK_OP_MASK_ALL 3

enum run_kind { RUN_NONE, RUN_LBIST, RUN_COMPRESSED };

struct registers {
  unsigned ctrl;
  unsigned irq_enable;
  unsigned status;
  unsigned chain_cfg;
  unsigned pattern_count;
  unsigned capture_cfg;
  unsigned pulse_cfg;
  unsigned toggle_cfg;
  unsigned long long seed;
  unsigned long long expect;
  unsigned long long signature;
  unsigned pattern_index;
  unsigned run_cycles;
  unsigned mask[MAX_CHAINS / 32];
};

struct run_state {
  enum run_kind kind;
  int stop_pending;
  int busy_known;
  int result_known;
  int signature_known;
  int pattern_index_known;
  int run_cycles_known;
};

struct lbist_result {
  unsigned long long signature;
  int signature_known;
  long long run_cycles;
  long long num_shifts;
  long long stored_shifts;
  unsigned *chain_in;
  unsigned pattern_count;
  int faulted;
};

struct compressed_state {
  unsigned shadow_code;
  unsigned active_code;
  unsigned patterns;
  int num_shifts;
  int shift_capacity;
  unsigned *scan_out;
  unsigned *scan_out_known;
  unsigned char *loaded;
};

/* boundary-scan state that reaches core_in, 0, 1 or x per pin */
struct pin_state {
  int instruction;
  unsigned char input_update[MAX_IO];
  unsigned char pad_in[MAX_IO];
};

static struct {
  int num_chains;
  int num_channels;
  int num_domains;
  int num_lanes;
  int num_io;
  int mask_words;
  int code_width;
  int code_cycles;
  unsigned domain_mask;
  unsigned long long tap_mask[MAX_CHAINS];
  int test_active;
  int mode_change_open;
  unsigned char x_source[MAX_CHAINS];
  unsigned stopped_domains;
  struct registers regs;
  struct run_state run;
  struct lbist_result lbist;
  struct compressed_state cs;
  struct pin_state pins;
  int core_length;
  int core_base;
  unsigned char *core;
  unsigned char *row_scratch;
  unsigned char *row_saved;
} model;

/* three-valued logic on 0, 1 and x */
static unsigned char logic_not(unsigned char a) {
  return a == CLB_MODEL_BIT_X ? CLB_MODEL_BIT_X : (unsigned char)(a ^ 1u);
}

static unsigned char logic_and(unsigned char a, unsigned char b) {
  if (a == CLB_MODEL_BIT_0 || b == CLB_MODEL_BIT_0) return CLB_MODEL_BIT_0;
  if (a == CLB_MODEL_BIT_1 && b == CLB_MODEL_BIT_1) return CLB_MODEL_BIT_1;
  return CLB_MODEL_BIT_X;
}

static unsigned char logic_xor(unsigned char a, unsigned char b) {
  if (a == CLB_MODEL_BIT_X || b == CLB_MODEL_BIT_X) return CLB_MODEL_BIT_X;
  return (unsigned char)(a ^ b);
}

static int parity64(unsigned long long v) { return __builtin_parityll(v); }

static int log2_int(int v) {
  int n = 0;
  while ((1 << n) < v) n++;
  return n;
}

/* datapath steps */
static const unsigned char (*injector_table(int num_channels))[2] {
  if (num_channels == CLB_RING_LARGE_CHANNELS) return clb_ring_large_injectors;
  if (num_channels == CLB_RING_SMALL_CHANNELS) return clb_ring_small_injectors;
  return NULL;
}

static unsigned long long injection(unsigned channel_word, int num_channels) {
  const unsigned char(*stages)[2] = injector_table(num_channels);
  unsigned long long j = 0;
  int k;
  if (!stages) return 0;
  for (k = 0; k < num_channels; k++) {
    if ((channel_word >> k) & 1u) {
      j ^= 1ULL << stages[k][0];
      j ^= 1ULL << stages[k][1];
    }
  }
  return j;
}

/* every stage takes its predecessor, and each destination also its source */
static unsigned long long ring_advance(unsigned long long r) {
  unsigned long long next = (r << 1) | (r >> 63);
  int f;
  for (f = 0; f < CLB_RING_FEEDBACK_COUNT; f++)
    next ^= ((r >> clb_ring_feedback[f][0]) & 1ULL) << clb_ring_feedback[f][1];
  return next;
}

unsigned long long clb_model_ring_step(unsigned long long r, unsigned int channel_word,
                                       int num_channels, int inject) {
  unsigned long long next = ring_advance(r);
  if (inject) next ^= injection(channel_word, num_channels);
  return next;
}

unsigned long long clb_model_misr_step(unsigned long long m, unsigned int compacted,
                                       int num_channels) {
  unsigned long long feedback = (m >> 63) ? (MISR_TAPS | 1ULL) : 0ULL;
  unsigned long long e = 0;
  int k;
  for (k = 0; k < num_channels; k++) {
    if ((compacted >> k) & 1u) e |= 1ULL << ((64 / num_channels) * k + 32 / num_channels);
  }
  return (m << 1) ^ feedback ^ e;
}

unsigned int clb_model_toggle_step(unsigned int q) {
  unsigned msb = (q >> (TOGGLE_WIDTH - 1)) & 1u;
  unsigned next = (q << 1) & 0xFFFFu;
  if (msb) next ^= TOGGLE_TAPS | 1u;
  return next;
}

/* hold group update enables for one shift cycle, bit g for group g */
static unsigned group_enables(unsigned toggle_cfg, unsigned q) {
  unsigned weight = (toggle_cfg >> 4) & 7u;
  unsigned enables = 0;
  unsigned g, j;
  if (!(toggle_cfg & TOGGLE_CFG_ENABLE)) return (1u << HOLD_GROUPS) - 1u;
  for (g = 0; g < HOLD_GROUPS; g++) {
    unsigned on = 1;
    for (j = 0; j < weight && j < MAX_TOGGLE_WEIGHT; j++) on &= (q >> (g + HOLD_GROUPS * j)) & 1u;
    enables |= on << g;
  }
  return enables;
}

static unsigned long long hold_update(unsigned long long hold, unsigned long long ring,
                                      unsigned enables) {
  unsigned g;
  for (g = 0; g < HOLD_GROUPS; g++) {
    if ((enables >> g) & 1u) {
      unsigned long long group = 0xFFFFULL << (GROUP_WIDTH * g);
      hold = (hold & ~group) | (ring & group);
    }
  }
  return hold;
}

static void phase_shift(unsigned long long hold, unsigned *chain_in) {
  int c;
  memset(chain_in, 0, sizeof(unsigned) * CHAIN_IN_WORDS);
  for (c = 0; c < model.num_chains; c++) {
    if (parity64(hold & model.tap_mask[c])) chain_in[c >> 5] |= 1u << (c & 31);
  }
}

/* mask code decode, 1 when chain c is masked */
static int code_masks(unsigned code, int chain) {
  int index_width = model.code_width - 2;
  unsigned op = (code >> index_width) & 3u;
  int index = (int)(code & ((1u << index_width) - 1u));
  switch (op) {
    case MASK_OP_MASK_ONE:
      return chain == index;
    case MASK_OP_OBSERVE_ONE:
      return chain != index;
    case MASK_OP_MASK_ALL:
      return 1;
    default:
      return 0;
  }
}

static int chain_masked(unsigned code, int chain) {
  if ((model.regs.mask[chain >> 5] >> (chain & 31)) & 1u) return 1;
  return code_masks(code, chain);
}

/* core under test */
static void capture_pulse(int num_chains, int num_domains, int num_io, int length, int domain,
                          unsigned char *state, const unsigned char *core_in,
                          const unsigned char *x_source, unsigned char *scratch,
                          unsigned char *saved) {
  int first_saved = 0;
  int c, i;
  if (length <= 0 || num_domains <= 0) return;

  /* chain 0 is read by the last chain after it has been rewritten when it shares the domain */
  if (domain % num_domains == 0 && (num_chains - 1) % num_domains == domain) {
    memcpy(saved, state, (size_t)length);
    first_saved = 1;
  }

  for (c = domain; c < num_chains; c += num_domains) {
    const unsigned char *own = state + (size_t)c * length;
    int neighbor_chain = (c + 1) % num_chains;
    const unsigned char *neighbor = (neighbor_chain == 0 && first_saved)
                                        ? saved
                                        : state + (size_t)neighbor_chain * length;
    unsigned char pin = core_in ? core_in[c % num_io] : 0;
    int pin_position = (c / num_io) % length;

    for (i = 0; i < length; i++) {
      unsigned char next_bit = own[(i + 1) % length];
      unsigned char term = logic_and(next_bit, logic_not(neighbor[i]));
      unsigned char bit = logic_xor(own[i], term);
      if (i == pin_position) bit = logic_xor(bit, pin);
      scratch[i] = bit;
    }
    if (x_source && x_source[c]) scratch[0] = CLB_MODEL_BIT_X;
    memcpy(state + (size_t)c * length, scratch, (size_t)length);
  }
}

void clb_model_core_capture(int num_chains, int num_domains, int num_io, int length, int domain,
                            const unsigned char *state, const unsigned char *core_in,
                            unsigned char *next) {
  unsigned char *scratch;
  unsigned char *saved;
  if (length <= 0 || num_chains <= 0) return;
  memcpy(next, state, (size_t)num_chains * length);
  scratch = (unsigned char *)malloc((size_t)length);
  saved = (unsigned char *)malloc((size_t)length);
  if (scratch && saved)
    capture_pulse(num_chains, num_domains, num_io > 0 ? num_io : 1, length, domain, next,
                  core_in, NULL, scratch, saved);
  free(scratch);
  free(saved);
}

static void core_resize(int length) {
  size_t bits;
  if (length < 1) length = 1;
  if (length == model.core_length && model.core) return;
  bits = (size_t)model.num_chains * length;
  free(model.core);
  free(model.row_scratch);
  free(model.row_saved);
  model.core = (unsigned char *)malloc(bits);
  model.row_scratch = (unsigned char *)malloc((size_t)length);
  model.row_saved = (unsigned char *)malloc((size_t)length);
  memset(model.core, CLB_MODEL_BIT_X, bits);
  model.core_length = length;
  model.core_base = 0;
}

static void core_unknown(void) {
  if (model.core) memset(model.core, CLB_MODEL_BIT_X, (size_t)model.num_chains * model.core_length);
}

/* one shift of every chain, out[c] gets chain_out during the cycle */
static void core_shift(const unsigned *chain_in, unsigned char *out) {
  int length = model.core_length;
  int c;
  model.core_base = (model.core_base + length - 1) % length;
  for (c = 0; c < model.num_chains; c++) {
    unsigned char *cell = model.core + (size_t)c * length + model.core_base;
    out[c] = *cell;
    *cell = (unsigned char)((chain_in[c >> 5] >> (c & 31)) & 1u);
  }
}

/* rows are kept rotated by core_base so that a shift moves no data */
static void core_normalize(void) {
  int length = model.core_length;
  int c, i;
  if (model.core_base == 0) return;
  for (c = 0; c < model.num_chains; c++) {
    unsigned char *row = model.core + (size_t)c * length;
    for (i = 0; i < length; i++) model.row_scratch[i] = row[(model.core_base + i) % length];
    memcpy(row, model.row_scratch, (size_t)length);
  }
  model.core_base = 0;
}

static unsigned capture_domain_mask(unsigned pattern) {
  unsigned enabled = (model.regs.capture_cfg >> CAPTURE_CFG_DOMAIN_ENABLE_LSB) & model.domain_mask;
  unsigned count = 0;
  unsigned position;
  int d;
  if (!(model.regs.capture_cfg & CAPTURE_CFG_ROTATE)) return enabled;
  for (d = 0; d < model.num_domains; d++) count += (enabled >> d) & 1u;
  if (count == 0) return 0;
  position = pattern % count;
  for (d = 0; d < model.num_domains; d++) {
    if ((enabled >> d) & 1u) {
      if (position == 0) return 1u << d;
      position--;
    }
  }
  return 0;
}

/* pin state */
static int instruction_isolates(int instruction) {
  switch (instruction) {
    case OPCODE_EXTEST:
    case OPCODE_CLAMP:
    case OPCODE_HIGHZ:
    case OPCODE_EXTEST_PULSE:
    case OPCODE_EXTEST_TRAIN:
      return 1;
    default:
      return 0;
  }
}

static int instruction_selects_boundary(int instruction) {
  switch (instruction) {
    case OPCODE_EXTEST:
    case OPCODE_SAMPLE:
    case OPCODE_PRELOAD:
    case OPCODE_EXTEST_PULSE:
    case OPCODE_EXTEST_TRAIN:
      return 1;
    default:
      return 0;
  }
}

static void pins_core_in(unsigned char *core_in) {
  int safe = (model.regs.ctrl & CTRL_TEST_MODE) && !(model.regs.ctrl & CTRL_MODE);
  int isolate = instruction_isolates(model.pins.instruction);
  int i;
  for (i = 0; i < model.num_io; i++) {
    if (safe)
      core_in[i] = CLB_MODEL_BIT_0;
    else
      core_in[i] = isolate ? model.pins.input_update[i] : model.pins.pad_in[i];
  }
}

/* returns 1 when a stopped domain faulted, which ends the run with no further capture */
static int core_capture_pattern(unsigned pattern) {
  unsigned domains = capture_domain_mask(pattern);
  unsigned char core_in[MAX_IO];
  int d, pulse;
  core_normalize();
  pins_core_in(core_in);
  for (d = 0; d < model.num_domains; d++) {
    int pulses = (int)((model.regs.pulse_cfg >> (2 * d)) & 3u) + 1;
    if (!((domains >> d) & 1u)) continue;
    if ((model.stopped_domains >> d) & 1u) {
      clb_model_clock_fault(d);
      return 1;
    }
    for (pulse = 0; pulse < pulses; pulse++)
      capture_pulse(model.num_chains, model.num_domains, model.num_io, model.core_length, d,
                    model.core, core_in, model.x_source, model.row_scratch, model.row_saved);
  }
  return 0;
}

/* compaction of one unload cycle, returns the channel word and sets unknown channels */
static unsigned compact(const unsigned char *out, unsigned code, unsigned *unknown) {
  unsigned word = 0;
  unsigned x_channels = 0;
  int c;
  for (c = 0; c < model.num_chains; c++) {
    int channel = c % model.num_channels;
    if (chain_masked(code, c)) continue;
    if (out[c] == CLB_MODEL_BIT_X)
      x_channels |= 1u << channel;
    else
      word ^= (unsigned)out[c] << channel;
  }
  *unknown = x_channels;
  return word & ~x_channels;
}

/* lbist schedule, run when START is accepted */
static void lbist_run(void) {
  unsigned length = model.regs.chain_cfg & 0x1FFFu;
  unsigned settle = (model.regs.chain_cfg >> 16) & 0x1Fu;
  unsigned window = model.regs.capture_cfg & 0xFFFu;
  unsigned patterns = model.regs.pattern_count & PATTERN_COUNT_MASK;
  unsigned long long ring = model.regs.seed;
  unsigned long long hold = ring;
  unsigned long long misr = 0;
  unsigned q = (model.regs.toggle_cfg >> 16) & 0xFFFFu;
  unsigned chain_in[CHAIN_IN_WORDS];
  unsigned char out[MAX_CHAINS];
  long long index = 0;
  int x_seen = 0;
  int truncated = 0;
  unsigned p, k;

  core_resize((int)length);
  model.lbist.pattern_count = patterns;
  model.lbist.faulted = 0;
  model.lbist.num_shifts = (long long)(patterns + 1) * length;
  model.lbist.stored_shifts =
      model.lbist.num_shifts < MAX_STORED_SHIFTS ? model.lbist.num_shifts : MAX_STORED_SHIFTS;
  free(model.lbist.chain_in);
  model.lbist.chain_in =
      (unsigned *)calloc((size_t)model.lbist.stored_shifts + 1, sizeof(unsigned) * CHAIN_IN_WORDS);

  /* A run longer than the stored shifts is modelled only that far and has no known signature,
   * because the largest PATTERN_COUNT would take the model minutes at START. */
  for (p = 0; p <= patterns && !truncated; p++) {
    for (k = 0; k < length; k++) {
      if (index == model.lbist.stored_shifts) {
        truncated = 1;
        break;
      }
      phase_shift(hold, chain_in);
      memcpy(model.lbist.chain_in + (size_t)index * CHAIN_IN_WORDS, chain_in, sizeof(chain_in));
      core_shift(chain_in, out);

      /* the unload of pattern 0 holds the core's unknown start state */
      if (p > 0) {
        unsigned unknown;
        unsigned word = compact(out, MASK_OP_NONE, &unknown);
        if (unknown) x_seen = 1;
        misr = clb_model_misr_step(misr, word, model.num_channels);
      }

      hold = hold_update(hold, ring, group_enables(model.regs.toggle_cfg, q));
      ring = ring_advance(ring);
      q = clb_model_toggle_step(q);
      index++;
    }
    if (!truncated && p < patterns && core_capture_pattern(p)) {
      model.lbist.faulted = 1;
      break;
    }
  }

  model.lbist.signature = misr;
  model.lbist.signature_known = !x_seen && !model.lbist.faulted && !truncated;
  model.lbist.run_cycles =
      6LL + settle + (long long)patterns * (length + 2LL * settle + window) + length;
}

static void command_stop(void);

/* compressed scan */
static int cs_reserve(int shifts) {
  if (shifts <= model.cs.shift_capacity) return 1;
  free(model.cs.scan_out);
  free(model.cs.scan_out_known);
  model.cs.scan_out = (unsigned *)calloc((size_t)shifts, sizeof(unsigned));
  model.cs.scan_out_known = (unsigned *)calloc((size_t)shifts, sizeof(unsigned));
  if (!model.cs.scan_out || !model.cs.scan_out_known) {
    model.cs.shift_capacity = 0;
    return 0;
  }
  model.cs.shift_capacity = shifts;
  return 1;
}

static void cs_start(void) {
  core_resize((int)(model.regs.chain_cfg & 0x1FFFu));
  model.cs.active_code = (unsigned)MASK_OP_MASK_ALL << (model.code_width - 2);
  model.cs.patterns = 0;
  model.cs.num_shifts = 0;
  free(model.cs.loaded);
  model.cs.loaded = NULL;
}

static int cs_pattern_words(int high_cycles, const unsigned *words) {
  int init_cycles = (int)((model.regs.chain_cfg >> 24) & 0xFFu);
  unsigned channel_mask = (1u << model.num_channels) - 1u;
  unsigned code_mask = (1u << model.code_width) - 1u;
  unsigned q = (model.regs.toggle_cfg >> 16) & 0xFFFFu;
  unsigned long long ring = 0;
  unsigned long long hold = 0;
  unsigned chain_in[CHAIN_IN_WORDS];
  unsigned char out[MAX_CHAINS];
  int shifts, i, s;
  size_t bits;

  if (model.run.kind != RUN_COMPRESSED || model.run.stop_pending || high_cycles <= 0) return 1;
  shifts = high_cycles > init_cycles ? high_cycles - init_cycles : 0;
  if (!cs_reserve(shifts > 0 ? shifts : 1)) return 1;

  /* init cycles, all of them even when the pin falls early */
  for (i = 0; i < init_cycles; i++) {
    unsigned word = words[i] & channel_mask;
    if (i == 0) {
      ring = injection(word, model.num_channels);
      hold = 0;
      q = (model.regs.toggle_cfg >> 16) & 0xFFFFu;
    } else {
      hold = ring;
      ring = ring_advance(ring) ^ injection(word, model.num_channels);
    }
    model.cs.shadow_code = ((model.cs.shadow_code << model.num_channels) | word) & code_mask;
  }

  /* shifts, unloading the previous pattern under the active code */
  for (s = 0; s < shifts; s++) {
    unsigned word = words[init_cycles + s] & channel_mask;
    unsigned unknown;
    phase_shift(hold, chain_in);
    core_shift(chain_in, out);
    model.cs.scan_out[s] = compact(out, model.cs.active_code, &unknown);
    model.cs.scan_out_known[s] = channel_mask & ~unknown;
    hold = hold_update(hold, ring, group_enables(model.regs.toggle_cfg, q));
    ring = ring_advance(ring) ^ injection(word, model.num_channels);
    q = clb_model_toggle_step(q);
  }
  model.cs.num_shifts = shifts;

  /* content before capture, for checking care bits */
  core_normalize();
  bits = (size_t)model.num_chains * model.core_length;
  free(model.cs.loaded);
  model.cs.loaded = (unsigned char *)malloc(bits);
  if (model.cs.loaded) memcpy(model.cs.loaded, model.core, bits);

  /* capture */
  model.cs.active_code = model.cs.shadow_code;
  if (core_capture_pattern(model.cs.patterns)) command_stop();
  model.cs.patterns++;
  return 0;
}

/* encoder: each ring stage is a linear form over the channel bits of the load */
typedef unsigned long long form_word;

static void form_xor(form_word *target, const form_word *source, int words) {
  int i;
  for (i = 0; i < words; i++) target[i] ^= source[i];
}

static unsigned long long random_next(unsigned long long *state) {
  unsigned long long x = *state;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

struct care {
  int time;
  int chain;
  int value;
};

static int care_order(const void *a, const void *b) {
  const struct care *left = (const struct care *)a;
  const struct care *right = (const struct care *)b;
  return (left->time > right->time) - (left->time < right->time);
}

static int cs_encode_plain(int num_shifts, int num_cares, const int *care_chain,
                           const int *care_pos, const int *care_value, unsigned *words) {
  int init_cycles = (int)((model.regs.chain_cfg >> 24) & 0xFFu);
  int channels = model.num_channels;
  const unsigned char(*injectors)[2] = injector_table(channels);
  int num_words = init_cycles + num_shifts;
  int num_vars = num_words * channels;
  int form_words = (num_vars + 63) / 64;
  int max_rows = num_cares + model.code_width;
  int group_chains = model.num_chains / HOLD_GROUPS;
  form_word *forms = NULL;
  form_word *sources = NULL;
  form_word *stage[RING_WIDTH];
  form_word *equations = NULL;
  unsigned char *rhs = NULL;
  struct care *cares = NULL;
  int source[HOLD_GROUPS];
  int *care_source = NULL;
  unsigned char *assignment = NULL;
  int *pivot_column = NULL;
  unsigned q = (model.regs.toggle_cfg >> 16) & 0xFFFFu;
  int rows = 0, rank = 0, next_care = 0;
  int solved = 0;
  int i, j, s, t, g, column;
  unsigned long long random_state;

  if (init_cycles < 1 || num_shifts < 0 || num_cares < 0) return 0;
  if (num_shifts > 0x100000) return 0;

  forms = (form_word *)calloc((size_t)RING_WIDTH * form_words + 1, sizeof(form_word));
  sources =
      (form_word *)calloc((size_t)CLB_RING_FEEDBACK_COUNT * form_words + 1, sizeof(form_word));
  equations = (form_word *)calloc((size_t)(max_rows + 1) * form_words + 1, sizeof(form_word));
  rhs = (unsigned char *)calloc((size_t)max_rows + 1, 1);
  cares = (struct care *)calloc((size_t)num_cares + 1, sizeof(struct care));
  care_source = (int *)calloc((size_t)num_shifts * HOLD_GROUPS + 1, sizeof(int));
  assignment = (unsigned char *)calloc((size_t)num_vars + 1, 1);
  pivot_column = (int *)calloc((size_t)max_rows + 1, sizeof(int));
  if (!injectors || !forms || !sources || !equations || !rhs || !cares || !care_source ||
      !assignment || !pivot_column)
    goto done;
  for (i = 0; i < RING_WIDTH; i++) stage[i] = forms + (size_t)i * form_words;

  /* ring time whose value each hold group shows at every shift, -1 for a cleared group */
  for (g = 0; g < HOLD_GROUPS; g++) source[g] = init_cycles >= 2 ? init_cycles - 2 : -1;
  for (s = 0; s < num_shifts; s++) {
    unsigned enables = group_enables(model.regs.toggle_cfg, q);
    for (g = 0; g < HOLD_GROUPS; g++) {
      care_source[s * HOLD_GROUPS + g] = source[g];
      if ((enables >> g) & 1u) source[g] = init_cycles - 1 + s;
    }
    q = clb_model_toggle_step(q);
  }

  /* care bits as (ring time, chain, value) */
  for (i = 0; i < num_cares; i++) {
    int chain = care_chain[i];
    int pos = care_pos[i];
    if (chain < 0 || chain >= model.num_chains || pos < 0 || pos >= num_shifts ||
        pos >= (int)(model.regs.chain_cfg & 0x1FFFu))
      goto done;
    s = num_shifts - 1 - pos;
    cares[i].time = care_source[s * HOLD_GROUPS + chain / group_chains];
    cares[i].chain = chain;
    cares[i].value = care_value[i] & 1;
  }
  qsort(cares, (size_t)num_cares, sizeof(struct care), care_order);

  /* mask code bits of the last init words select NONE */
  for (i = 0; i < model.code_width; i++) {
    int word = init_cycles - 1 - i / channels;
    if (word < 0) continue;
    column = word * channels + i % channels;
    equations[(size_t)rows * form_words + column / 64] |= 1ULL << (column % 64);
    rhs[rows++] = 0;
  }

  /* cleared hold groups */
  while (next_care < num_cares && cares[next_care].time < 0) {
    rhs[rows++] = (unsigned char)cares[next_care].value;
    next_care++;
  }

  /* run the ring symbolically and take an equation for every care bit at its time */
  for (t = 0; t < num_words && next_care < num_cares; t++) {
    if (t > 0) {
      form_word *last = stage[RING_WIDTH - 1];
      for (i = 0; i < CLB_RING_FEEDBACK_COUNT; i++)
        memcpy(sources + (size_t)i * form_words, stage[clb_ring_feedback[i][0]],
               sizeof(form_word) * (size_t)form_words);
      for (i = RING_WIDTH - 1; i > 0; i--) stage[i] = stage[i - 1];
      stage[0] = last;
      for (i = 0; i < CLB_RING_FEEDBACK_COUNT; i++)
        form_xor(stage[clb_ring_feedback[i][1]], sources + (size_t)i * form_words, form_words);
    }
    for (j = 0; j < channels; j++) {
      int var = t * channels + j;
      stage[injectors[j][0]][var / 64] ^= 1ULL << (var % 64);
      stage[injectors[j][1]][var / 64] ^= 1ULL << (var % 64);
    }
    while (next_care < num_cares && cares[next_care].time == t) {
      form_word *row = equations + (size_t)rows * form_words;
      unsigned long long mask = model.tap_mask[cares[next_care].chain];
      for (i = 0; i < RING_WIDTH; i++) {
        if ((mask >> i) & 1ULL) form_xor(row, stage[i], form_words);
      }
      rhs[rows++] = (unsigned char)cares[next_care].value;
      next_care++;
    }
  }
  if (next_care < num_cares) goto done;

  /* gauss-jordan elimination over gf(2) */
  for (column = 0; column < num_vars && rank < rows; column++) {
    int word = column / 64;
    form_word bit = 1ULL << (column % 64);
    int pivot = -1;
    for (i = rank; i < rows; i++) {
      if (equations[(size_t)i * form_words + word] & bit) {
        pivot = i;
        break;
      }
    }
    if (pivot < 0) continue;
    if (pivot != rank) {
      form_word *a = equations + (size_t)pivot * form_words;
      form_word *b = equations + (size_t)rank * form_words;
      unsigned char swap_rhs = rhs[pivot];
      for (j = 0; j < form_words; j++) {
        form_word swap = a[j];
        a[j] = b[j];
        b[j] = swap;
      }
      rhs[pivot] = rhs[rank];
      rhs[rank] = swap_rhs;
    }
    for (i = 0; i < rows; i++) {
      if (i != rank && (equations[(size_t)i * form_words + word] & bit)) {
        form_xor(equations + (size_t)i * form_words, equations + (size_t)rank * form_words,
                 form_words);
        rhs[i] ^= rhs[rank];
      }
    }
    pivot_column[rank++] = column;
  }
  for (i = rank; i < rows; i++) {
    if (rhs[i]) goto done;
  }

  /* free variables take a fixed pseudo-random fill */
  random_state = 0x9E3779B97F4A7C15ULL ^ ((unsigned long long)num_shifts << 20) ^
                 (unsigned long long)num_cares;
  for (i = 0; i < num_vars; i++) assignment[i] = (unsigned char)(random_next(&random_state) & 1u);
  for (i = 0; i < rank; i++) assignment[pivot_column[i]] = 0;
  for (i = 0; i < rank; i++) {
    const form_word *row = equations + (size_t)i * form_words;
    int value = rhs[i];
    for (j = 0; j < num_vars; j++) {
      if (assignment[j] && ((row[j / 64] >> (j % 64)) & 1ULL)) value ^= 1;
    }
    assignment[pivot_column[i]] = (unsigned char)value;
  }
  for (i = 0; i < num_words; i++) {
    unsigned word = 0;
    for (j = 0; j < channels; j++) word |= (unsigned)assignment[i * channels + j] << j;
    words[i] = word;
  }
  solved = 1;

done:
  free(forms);
  free(sources);
  free(equations);
  free(rhs);
  free(cares);
  free(care_source);
  free(assignment);
  free(pivot_column);
  return solved;
}

/* register file */
static void registers_reset(void) {
  memset(&model.regs, 0, sizeof(model.regs));
  model.run.kind = RUN_NONE;
  model.run.stop_pending = 0;
  model.run.busy_known = 1;
  model.run.result_known = 1;
  model.run.signature_known = 1;
  model.run.pattern_index_known = 1;
  model.run.run_cycles_known = 1;
  model.test_active = 0;
  model.mode_change_open = 0;
}

static int busy(void) { return model.run.kind != RUN_NONE; }

static int address_mapped(int word_addr) {
  if (word_addr >= ADDR_ID && word_addr <= ADDR_TOGGLE_CFG) return 1;
  if (word_addr >= ADDR_SEED_LO && word_addr <= ADDR_RUN_CYCLES) return 1;
  return word_addr >= ADDR_MASK_BASE && word_addr < ADDR_MASK_BASE + model.mask_words;
}

static unsigned status_value(void) {
  unsigned value = model.regs.status;
  if (busy()) value |= STATUS_BUSY;
  if (model.test_active) value |= STATUS_TEST_ACTIVE;
  return value;
}

static unsigned read_register(int word_addr) {
  switch (word_addr) {
    case ADDR_ID:
      return (unsigned)model.num_channels | ((unsigned)model.num_domains << 8) |
             ((unsigned)model.num_lanes << 16) | ((unsigned)model.num_io << 24);
    case ADDR_ID_CHAINS:
      return (unsigned)model.num_chains | ((unsigned)MAX_CHAIN_LENGTH << 16);
    case ADDR_CTRL:
      return model.regs.ctrl;
    case ADDR_IRQ_ENABLE:
      return model.regs.irq_enable;
    case ADDR_STATUS:
      return status_value();
    case ADDR_CHAIN_CFG:
      return model.regs.chain_cfg;
    case ADDR_PATTERN_COUNT:
      return model.regs.pattern_count;
    case ADDR_CAPTURE_CFG:
      return model.regs.capture_cfg;
    case ADDR_PULSE_CFG:
      return model.regs.pulse_cfg;
    case ADDR_TOGGLE_CFG:
      return model.regs.toggle_cfg;
    case ADDR_SEED_LO:
      return (unsigned)model.regs.seed;
    case ADDR_SEED_HI:
      return (unsigned)(model.regs.seed >> 32);
    case ADDR_EXPECT_LO:
      return (unsigned)model.regs.expect;
    case ADDR_EXPECT_HI:
      return (unsigned)(model.regs.expect >> 32);
    case ADDR_SIGNATURE_LO:
      return (unsigned)model.regs.signature;
    case ADDR_SIGNATURE_HI:
      return (unsigned)(model.regs.signature >> 32);
    case ADDR_PATTERN_INDEX:
      return model.regs.pattern_index;
    case ADDR_RUN_CYCLES:
      return model.regs.run_cycles;
    default:
      if (word_addr >= ADDR_MASK_BASE) return model.regs.mask[word_addr - ADDR_MASK_BASE];
      return 0;
  }
}

static unsigned merge(unsigned old, unsigned data, unsigned byte_mask, unsigned field_mask) {
  unsigned keep = ~byte_mask | ~field_mask;
  return (old & keep) | (data & byte_mask & field_mask);
}

static unsigned long long merge_half(unsigned long long old, unsigned data, unsigned byte_mask,
                                     int high) {
  int shift = high ? 32 : 0;
  unsigned half = (unsigned)(old >> shift);
  half = merge(half, data, byte_mask, 0xFFFFFFFFu);
  return (old & ~(0xFFFFFFFFULL << shift)) | ((unsigned long long)half << shift);
}

static int configuration_valid(void) {
  unsigned weight = (model.regs.toggle_cfg >> 4) & 7u;
  unsigned toggle_seed = (model.regs.toggle_cfg >> 16) & 0xFFFFu;
  unsigned length = model.regs.chain_cfg & 0x1FFFu;
  unsigned init_cycles = (model.regs.chain_cfg >> 24) & 0xFFu;
  if (!model.test_active || !(model.regs.ctrl & CTRL_TEST_MODE)) return 0;
  if (weight > MAX_TOGGLE_WEIGHT) return 0;
  if ((model.regs.toggle_cfg & TOGGLE_CFG_ENABLE) && weight != 0 && toggle_seed == 0) return 0;
  if (model.regs.ctrl & CTRL_MODE) return init_cycles >= (unsigned)model.code_cycles;
  return length >= 1 && length <= MAX_CHAIN_LENGTH && model.regs.pattern_count != 0 &&
         model.regs.seed != 0;
}

static int command_start(void) {
  if (busy()) return 1;
  if (!configuration_valid()) {
    model.regs.status |= STATUS_CONFIG_ERROR;
    return 1;
  }
  model.regs.status &= ~(STATUS_DONE | STATUS_PASS | STATUS_FAIL);
  model.regs.pattern_index = 0;
  model.regs.run_cycles = 0;
  model.run.stop_pending = 0;
  model.run.busy_known = 1;
  model.run.result_known = 1;
  model.run.pattern_index_known = 0;
  model.run.run_cycles_known = 0;
  if (model.regs.ctrl & CTRL_MODE) {
    model.run.kind = RUN_COMPRESSED;
    cs_start();
  } else {
    model.run.kind = RUN_LBIST;
    model.run.signature_known = 0;
    lbist_run();
  }
  return 0;
}

static void command_stop(void) {
  if (!busy() || model.run.stop_pending) return;
  model.run.stop_pending = 1;
  model.run.busy_known = 0;
}

int clb_model_access(int master, int write, int word_addr, unsigned int wdata, int wstrb,
                     unsigned int *rdata) {
  unsigned byte_mask = 0;
  int b;

  *rdata = 0;
  word_addr &= WORD_ADDR_MASK;
  if (!address_mapped(word_addr)) return 1;
  if (!write) {
    *rdata = read_register(word_addr);
    return 0;
  }

  if (master == CLB_MODEL_MASTER_TAP) wstrb = 0xF;
  for (b = 0; b < 4; b++) {
    if ((wstrb >> b) & 1) byte_mask |= 0xFFu << (8 * b);
  }

  switch (word_addr) {
    case ADDR_ID:
    case ADDR_ID_CHAINS:
    case ADDR_SIGNATURE_LO:
    case ADDR_SIGNATURE_HI:
    case ADDR_PATTERN_INDEX:
    case ADDR_RUN_CYCLES:
      return 1;
    case ADDR_COMMAND: {
      unsigned command = wdata & byte_mask;
      if (command & COMMAND_STOP) {
        command_stop();
        return 0;
      }
      if (command & COMMAND_START) return command_start();
      return 0;
    }
    case ADDR_IRQ_ENABLE:
      model.regs.irq_enable = merge(model.regs.irq_enable, wdata, byte_mask, 1u);
      return 0;
    case ADDR_STATUS: {
      unsigned clear = wdata & byte_mask &
                       (STATUS_DONE | STATUS_CONFIG_ERROR | STATUS_CLOCK_ERROR |
                        STATUS_CAPTURE_TIMEOUT | STATUS_CAPTURE_OVERRUN |
                        (model.domain_mask << STATUS_DOMAIN_FAULT_LSB));
      model.regs.status &= ~clear;
      return 0;
    }
    default:
      break;
  }

  if (busy()) return 1;
  switch (word_addr) {
    case ADDR_CTRL: {
      unsigned old_mode = model.regs.ctrl & CTRL_TEST_MODE;
      if (model.mode_change_open && (byte_mask & 0xFFu)) return 1;
      model.regs.ctrl = merge(model.regs.ctrl, wdata, byte_mask, CTRL_MODE | CTRL_TEST_MODE);
      if ((model.regs.ctrl & CTRL_TEST_MODE) != old_mode) {
        model.mode_change_open = 1;
        model.test_active = 0;
      }
      break;
    }
    case ADDR_CHAIN_CFG:
      model.regs.chain_cfg = merge(model.regs.chain_cfg, wdata, byte_mask, CHAIN_CFG_MASK);
      break;
    case ADDR_PATTERN_COUNT:
      model.regs.pattern_count =
          merge(model.regs.pattern_count, wdata, byte_mask, PATTERN_COUNT_MASK);
      break;
    case ADDR_CAPTURE_CFG:
      model.regs.capture_cfg =
          merge(model.regs.capture_cfg, wdata, byte_mask,
                CAPTURE_CFG_MASK | (model.domain_mask << CAPTURE_CFG_DOMAIN_ENABLE_LSB));
      break;
    case ADDR_PULSE_CFG:
      model.regs.pulse_cfg = merge(model.regs.pulse_cfg, wdata, byte_mask,
                                   model.num_domains >= 16 ? 0xFFFFFFFFu
                                                           : (1u << (2 * model.num_domains)) - 1u);
      break;
    case ADDR_TOGGLE_CFG:
      model.regs.toggle_cfg = merge(model.regs.toggle_cfg, wdata, byte_mask, TOGGLE_CFG_MASK);
      break;
    case ADDR_SEED_LO:
    case ADDR_SEED_HI:
      model.regs.seed = merge_half(model.regs.seed, wdata, byte_mask, word_addr == ADDR_SEED_HI);
      break;
    case ADDR_EXPECT_LO:
    case ADDR_EXPECT_HI:
      model.regs.expect =
          merge_half(model.regs.expect, wdata, byte_mask, word_addr == ADDR_EXPECT_HI);
      break;
    default: {
      int w = word_addr - ADDR_MASK_BASE;
      model.regs.mask[w] = merge(model.regs.mask[w], wdata, byte_mask, 0xFFFFFFFFu);
      break;
    }
  }
  return 0;
}

/* lifecycle */
void clb_model_init(int num_chains, int num_channels, int num_domains, int num_lanes,
                    int num_io) {
  const unsigned char(*taps)[3];
  int c, i;

  free(model.core);
  free(model.row_scratch);
  free(model.row_saved);
  free(model.lbist.chain_in);
  free(model.cs.scan_out);
  free(model.cs.scan_out_known);
  free(model.cs.loaded);
  memset(&model, 0, sizeof(model));

  if (num_chains > MAX_CHAINS) num_chains = MAX_CHAINS;
  if (num_chains < HOLD_GROUPS) num_chains = HOLD_GROUPS;
  if (num_domains > MAX_DOMAINS) num_domains = MAX_DOMAINS;
  if (num_domains < 1) num_domains = 1;
  if (num_channels < 1) num_channels = 1;
  if (num_io > MAX_IO) num_io = MAX_IO;
  if (num_lanes > MAX_LANES) num_lanes = MAX_LANES;
  model.num_chains = num_chains;
  model.num_channels = num_channels;
  model.num_domains = num_domains;
  model.num_lanes = num_lanes;
  model.num_io = num_io > 0 ? num_io : 1;
  model.mask_words = (num_chains + 31) / 32;
  model.code_width = 2 + log2_int(num_chains);
  model.code_cycles = (model.code_width + num_channels - 1) / num_channels;
  model.domain_mask = (1u << num_domains) - 1u;

  taps = num_chains <= CLB_PHASE_SHIFTER_SMALL_CHAINS ? clb_phase_shifter_small_taps
                                                       : clb_phase_shifter_large_taps;
  for (c = 0; c < num_chains; c++) {
    for (i = 0; i < 3; i++) model.tap_mask[c] ^= 1ULL << taps[c][i];
  }

  registers_reset();
  core_resize(1);
  clb_model_pins_trst();
  memset(model.pins.pad_in, CLB_MODEL_BIT_X, sizeof(model.pins.pad_in));
}

void clb_model_engine_reset(void) {
  if (model.regs.ctrl & CTRL_TEST_MODE) core_unknown();
  registers_reset();
}

void clb_model_set_test_active(int active) {
  model.test_active = active != 0;
  if (model.test_active) model.mode_change_open = 0;
}

void clb_model_mode_change_closed(void) { model.mode_change_open = 0; }

int clb_model_mode_change_open(void) { return model.mode_change_open; }

/* events */
void clb_model_run_complete(void) {
  if (model.run.kind != RUN_LBIST) return;
  model.regs.status &= ~(STATUS_PASS | STATUS_FAIL);
  model.regs.status |= STATUS_DONE;
  model.run.kind = RUN_NONE;
  model.run.stop_pending = 0;
  model.run.busy_known = 1;

  /* a domain fault ends the run early with a fail */
  if (model.lbist.faulted) {
    model.regs.status |= STATUS_FAIL;
    model.run.result_known = 1;
    model.run.signature_known = 0;
    model.run.pattern_index_known = 0;
    model.run.run_cycles_known = 0;
    return;
  }
  model.regs.signature = model.lbist.signature;
  model.regs.pattern_index = model.lbist.pattern_count;
  model.regs.run_cycles = (unsigned)model.lbist.run_cycles;
  model.regs.status |= model.lbist.signature == model.regs.expect ? STATUS_PASS : STATUS_FAIL;
  model.run.result_known = model.lbist.signature_known;
  model.run.signature_known = model.lbist.signature_known;
  model.run.pattern_index_known = 1;
  model.run.run_cycles_known = 1;
}

void clb_model_capture_timeout(void) {
  if (!busy()) return;
  model.regs.status &= ~STATUS_PASS;
  model.regs.status |= STATUS_CAPTURE_TIMEOUT | STATUS_DONE | STATUS_FAIL;
  if (model.run.kind == RUN_LBIST) model.run.signature_known = 0;
  model.run.kind = RUN_NONE;
  model.run.stop_pending = 0;
  model.run.busy_known = 1;
  model.run.result_known = 1;
  model.run.pattern_index_known = 0;
  model.run.run_cycles_known = 0;
}

/* a test-mode watchdog report also closes the open mode change */
void clb_model_clock_fault(int domain) {
  model.mode_change_open = 0;
  model.regs.status |= STATUS_CLOCK_ERROR;
  if (domain >= 0 && domain < model.num_domains)
    model.regs.status |= 1u << (STATUS_DOMAIN_FAULT_LSB + domain);
}

void clb_model_run_idle(void) {
  if (!busy()) return;
  if (model.run.kind == RUN_LBIST) model.run.signature_known = 0;
  model.run.kind = RUN_NONE;
  model.run.stop_pending = 0;
  model.run.busy_known = 1;
  model.run.pattern_index_known = 0;
  model.run.run_cycles_known = 0;
}

void clb_model_capture_overrun(void) { model.regs.status |= STATUS_CAPTURE_OVERRUN; }

unsigned int clb_model_reg_known_mask(int word_addr) {
  word_addr &= WORD_ADDR_MASK;
  switch (word_addr) {
    case ADDR_STATUS: {
      unsigned known = 0xFFFFFFFFu;
      if (!model.run.busy_known) known &= ~STATUS_BUSY;
      if (!model.run.result_known) known &= ~(STATUS_PASS | STATUS_FAIL);
      return known;
    }
    case ADDR_SIGNATURE_LO:
    case ADDR_SIGNATURE_HI:
      return model.run.signature_known ? 0xFFFFFFFFu : 0;
    case ADDR_PATTERN_INDEX:
      return model.run.pattern_index_known ? 0xFFFFFFFFu : 0;
    case ADDR_RUN_CYCLES:
      return model.run.run_cycles_known ? 0xFFFFFFFFu : 0;
    default:
      return 0xFFFFFFFFu;
  }
}

int clb_model_reg_known(int word_addr) { return clb_model_reg_known_mask(word_addr) == 0xFFFFFFFFu; }

/* lbist expectations */
unsigned long long clb_model_expected_signature(void) { return model.lbist.signature; }

int clb_model_expected_run_cycles(void) {
  return model.lbist.run_cycles > 0x7FFFFFFFLL ? 0x7FFFFFFF : (int)model.lbist.run_cycles;
}

int clb_model_signature_known(void) { return model.lbist.signature_known; }

int clb_model_num_shifts(void) {
  return model.lbist.num_shifts > 0x7FFFFFFFLL ? 0x7FFFFFFF : (int)model.lbist.num_shifts;
}

void clb_model_chain_in(int shift_index, svBitVecVal *value) {
  int w;
  for (w = 0; w < CHAIN_IN_WORDS; w++) value[w] = 0;
  if (shift_index < 0 || shift_index >= model.lbist.stored_shifts || !model.lbist.chain_in) return;
  for (w = 0; w < CHAIN_IN_WORDS; w++)
    value[w] = model.lbist.chain_in[(size_t)shift_index * CHAIN_IN_WORDS + w];
}

int clb_model_capture_domains(int pattern) {
  if (pattern < 0) return 0;
  return (int)capture_domain_mask((unsigned)pattern);
}

void clb_model_domain_stopped(int domain, int stopped) {
  if (domain < 0 || domain >= model.num_domains) return;
  if (stopped)
    model.stopped_domains |= 1u << domain;
  else
    model.stopped_domains &= ~(1u << domain);
}

void clb_model_core_set_x(int chain, int is_x) {
  if (chain >= 0 && chain < model.num_chains) model.x_source[chain] = is_x != 0;
}

/* open arrays */
#ifdef CLB_MODEL_HAVE_SVDPI
static int array_size(const svOpenArrayHandle handle) { return svSize(handle, 1); }

static void *array_element(const svOpenArrayHandle handle, int index) {
  return svGetArrElemPtr1(handle, svLow(handle, 1) + index);
}
#else
static int array_size(const svOpenArrayHandle handle) {
  (void)handle;
  return 0x7FFFFFFF;
}

static void *array_element(const svOpenArrayHandle handle, int index) {
  return (unsigned *)handle + index;
}
#endif

static void array_read(const svOpenArrayHandle handle, int count, unsigned *target) {
  int size = array_size(handle);
  int i;
  for (i = 0; i < count; i++) {
    const unsigned *element = i < size ? (const unsigned *)array_element(handle, i) : NULL;
    target[i] = element ? *element : 0;
  }
}

/* compressed scan */
int clb_model_cs_pattern(int num_high_cycles, const svOpenArrayHandle words) {
  unsigned *copy;
  int refused;
  int init_cycles = (int)((model.regs.chain_cfg >> 24) & 0xFFu);
  int num_words = num_high_cycles > init_cycles ? num_high_cycles : init_cycles;
  if (num_high_cycles <= 0) return 1;

  /* a load shorter than the init cycles still takes the words of every init cycle */
  copy = (unsigned *)calloc((size_t)num_words + 1, sizeof(unsigned));
  if (!copy) return 1;
  array_read(words, num_words, copy);
  refused = cs_pattern_words(num_high_cycles, copy);
  free(copy);
  return refused;
}

/* plain arrays for simulators without open-array arguments */
int clb_model_cs_load(int num_high_cycles, const int *words) {
  int init_cycles = (int)((model.regs.chain_cfg >> 24) & 0xFFu);
  int num_words = num_high_cycles > init_cycles ? num_high_cycles : init_cycles;
  unsigned *copy;
  int refused, i;
  if (num_high_cycles <= 0) return 1;
  copy = (unsigned *)calloc((size_t)num_words + 1, sizeof(unsigned));
  if (!copy) return 1;
  for (i = 0; i < num_words; i++) copy[i] = (unsigned)words[i];
  refused = cs_pattern_words(num_high_cycles, copy);
  free(copy);
  return refused;
}

int clb_model_cs_encode_cube(int num_shifts, int num_cares, const int *care_chain,
                             const int *care_pos, const int *care_value, int *words) {
  int init_cycles = (int)((model.regs.chain_cfg >> 24) & 0xFFu);
  int num_words = init_cycles + (num_shifts > 0 ? num_shifts : 0);
  unsigned *solution;
  int solved, i;
  if (num_cares < 0 || num_shifts < 0) return 0;
  solution = (unsigned *)calloc((size_t)num_words + 1, sizeof(unsigned));
  if (!solution) return 0;
  solved = cs_encode_plain(num_shifts, num_cares, care_chain, care_pos, care_value, solution);
  if (solved) {
    for (i = 0; i < num_words; i++) words[i] = (int)solution[i];
  }
  free(solution);
  return solved;
}

unsigned int clb_model_cs_scan_out(int shift) {
  if (shift < 0 || shift >= model.cs.num_shifts) return 0;
  return model.cs.scan_out[shift];
}

unsigned int clb_model_cs_scan_out_known(int shift) {
  if (shift < 0 || shift >= model.cs.num_shifts) return (1u << model.num_channels) - 1u;
  return model.cs.scan_out_known[shift];
}

int clb_model_cs_num_shifts(void) { return model.cs.num_shifts; }

int clb_model_cs_encode(int num_shifts, int num_cares, const svOpenArrayHandle care_chain,
                        const svOpenArrayHandle care_pos, const svOpenArrayHandle care_value,
                        const svOpenArrayHandle words) {
  int init_cycles = (int)((model.regs.chain_cfg >> 24) & 0xFFu);
  int num_words = init_cycles + (num_shifts > 0 ? num_shifts : 0);
  unsigned *chains, *positions, *values, *solution;
  int size = array_size(words);
  int solved = 0;
  int i;

  if (num_cares < 0 || num_shifts < 0) return 0;
  chains = (unsigned *)malloc(sizeof(unsigned) * ((size_t)num_cares + 1));
  positions = (unsigned *)malloc(sizeof(unsigned) * ((size_t)num_cares + 1));
  values = (unsigned *)malloc(sizeof(unsigned) * ((size_t)num_cares + 1));
  solution = (unsigned *)calloc((size_t)num_words + 1, sizeof(unsigned));
  if (chains && positions && values && solution) {
    array_read(care_chain, num_cares, chains);
    array_read(care_pos, num_cares, positions);
    array_read(care_value, num_cares, values);
    solved = cs_encode_plain(num_shifts, num_cares, (const int *)chains, (const int *)positions,
                             (const int *)values, solution);
  }
  if (solved) {
    for (i = 0; i < num_words && i < size; i++) {
      unsigned *element = (unsigned *)array_element(words, i);
      if (element) *element = solution[i];
    }
  }
  free(chains);
  free(positions);
  free(values);
  free(solution);
  return solved;
}

unsigned int clb_model_cs_chain_bit(int chain, int pos) {
  if (!model.cs.loaded || chain < 0 || chain >= model.num_chains || pos < 0 ||
      pos >= model.core_length)
    return CLB_MODEL_BIT_X;
  return model.cs.loaded[(size_t)chain * model.core_length + pos];
}

/* boundary scan seen by the core */
void clb_model_pins_trst(void) {
  model.pins.instruction = OPCODE_IDCODE;
  memset(model.pins.input_update, CLB_MODEL_BIT_0, sizeof(model.pins.input_update));
}

void clb_model_pins_instruction(int opcode) { model.pins.instruction = opcode & 0x1F; }

/* Cell k ends a scan of count bits holding bit count - length + k. Cells that the scan did not
 * reach hold captured values, which are taken as unknown. */
void clb_model_pins_update_dr(const svBitVecVal *bits, int count) {
  int length = 3 * model.num_io + 3 * model.num_lanes;
  int i;
  if (!instruction_selects_boundary(model.pins.instruction)) return;
  for (i = 0; i < model.num_io; i++) {
    int cell = 3 * i;
    int from_end = length - 1 - cell;
    int position = CLB_MODEL_DR_WINDOW - 1 - from_end;
    if (count < length - cell || position < 0) {
      model.pins.input_update[i] = CLB_MODEL_BIT_X;
      continue;
    }
    model.pins.input_update[i] = (unsigned char)((bits[position / 32] >> (position % 32)) & 1u);
  }
}

void clb_model_pins_pad_in(unsigned int value, unsigned int known) {
  int i;
  for (i = 0; i < model.num_io; i++) {
    if ((known >> i) & 1u)
      model.pins.pad_in[i] = (unsigned char)((value >> i) & 1u);
    else
      model.pins.pad_in[i] = CLB_MODEL_BIT_X;
  }
}

unsigned int clb_model_pins_core_in(void) {
  unsigned char core_in[MAX_IO];
  unsigned value = 0;
  int i;
  pins_core_in(core_in);
  for (i = 0; i < model.num_io; i++) {
    if (core_in[i] == CLB_MODEL_BIT_1) value |= 1u << i;
  }
  return value;
}

unsigned int clb_model_pins_core_in_known(void) {
  unsigned char core_in[MAX_IO];
  unsigned known = 0;
  int i;
  pins_core_in(core_in);
  for (i = 0; i < model.num_io; i++) {
    if (core_in[i] != CLB_MODEL_BIT_X) known |= 1u << i;
  }
  return known;
}
