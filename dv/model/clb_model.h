#ifndef CLB_MODEL_H
#define CLB_MODEL_H

/* outside a simulator (self-test, shared library for the python checks) an
 * open array handle is a plain pointer to the first element. */
#if defined(__has_include)
#if __has_include(<svdpi.h>)
#include <svdpi.h>
#define CLB_MODEL_HAVE_SVDPI 1
#endif
#endif

#ifndef CLB_MODEL_HAVE_SVDPI
typedef unsigned int svBitVecVal;
typedef void *svOpenArrayHandle;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* core bit values, also returned by clb_model_cs_chain_bit */
#define CLB_MODEL_BIT_0 0
#define CLB_MODEL_BIT_1 1
#define CLB_MODEL_BIT_X 2

/* master numbers of clb_model_access */
#define CLB_MODEL_MASTER_TAP 0
#define CLB_MODEL_MASTER_APB 1

/* lifecycle */
void clb_model_init(int num_chains, int num_channels, int num_domains, int num_lanes, int num_io);
void clb_model_engine_reset(void);
void clb_model_set_test_active(int active);
void clb_model_mode_change_closed(void);
int clb_model_mode_change_open(void);

/* register access, returns 1 for an error response */
int clb_model_access(int master, int write, int word_addr, unsigned int wdata, int wstrb,
                     unsigned int *rdata);

/* events seen by the testbench */
void clb_model_run_complete(void);
void clb_model_capture_timeout(void);
void clb_model_clock_fault(int domain);
void clb_model_run_idle(void);
void clb_model_capture_overrun(void);
int clb_model_reg_known(int word_addr);
unsigned int clb_model_reg_known_mask(int word_addr);

/* lbist expectations */
unsigned long long clb_model_expected_signature(void);
int clb_model_expected_run_cycles(void);
int clb_model_signature_known(void);
int clb_model_num_shifts(void);
void clb_model_chain_in(int shift_index, svBitVecVal *value);
int clb_model_capture_domains(int pattern);

/* testbench core under test */
void clb_model_core_set_x(int chain, int is_x);
void clb_model_domain_stopped(int domain, int stopped);

/* boundary-scan pin state, bit CLB_MODEL_DR_WINDOW - 1 of a data register scan is the last
 * bit shifted in */
#define CLB_MODEL_DR_WINDOW 256
void clb_model_pins_trst(void);
void clb_model_pins_instruction(int opcode);
void clb_model_pins_update_dr(const svBitVecVal *bits, int count);
void clb_model_pins_pad_in(unsigned int value, unsigned int known);
unsigned int clb_model_pins_core_in(void);
unsigned int clb_model_pins_core_in_known(void);

/* compressed scan */
int clb_model_cs_pattern(int num_high_cycles, const svOpenArrayHandle words);
unsigned int clb_model_cs_scan_out(int shift);
unsigned int clb_model_cs_scan_out_known(int shift);
int clb_model_cs_num_shifts(void);
int clb_model_cs_encode(int num_shifts, int num_cares, const svOpenArrayHandle care_chain,
                        const svOpenArrayHandle care_pos, const svOpenArrayHandle care_value,
                        const svOpenArrayHandle words);
unsigned int clb_model_cs_chain_bit(int chain, int pos);
int clb_model_cs_load(int num_high_cycles, const int *words);
int clb_model_cs_encode_cube(int num_shifts, int num_cares, const int *care_chain,
                             const int *care_pos, const int *care_value, int *words);

/* single steps for the independent checks */
unsigned long long clb_model_ring_step(unsigned long long r, unsigned int channel_word,
                                       int num_channels, int inject);
unsigned long long clb_model_misr_step(unsigned long long m, unsigned int compacted,
                                       int num_channels);
unsigned int clb_model_toggle_step(unsigned int q);
void clb_model_core_capture(int num_chains, int num_domains, int num_io, int length, int domain,
                            const unsigned char *state, const unsigned char *core_in,
                            unsigned char *next);

#ifdef __cplusplus
}
#endif

#endif
