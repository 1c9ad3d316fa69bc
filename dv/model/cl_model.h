/* Carlingford-LDPC transaction-level reference model */
#ifndef CL_MODEL_H
#define CL_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifndef CL_Z
#define CL_Z 512
#endif

#define CL_COLS 72
#define CL_N (CL_COLS * CL_Z)
#define CL_CW_BYTES (CL_N / 8)
#define CL_PAYLOAD_BYTES (65 * CL_Z / 8)
#define CL_INFO_BYTES (66 * CL_Z / 8)
#define CL_CRC_OFFSET CL_PAYLOAD_BYTES
#define CL_SHORTENED_FIRST (65 * CL_Z + 32)
#define CL_SHORTENED_END (66 * CL_Z)
#define CL_LEVELS 7
#define CL_ITER_MAX 20
#define CL_LLR_MAX 7
#define CL_APP_MAX 63

/* Bit i of a packed codeword is bit (i mod 8) of byte i/8 */
#define CL_BIT(buf, i) (((buf)[(i) >> 3] >> ((i) & 7)) & 1u)

#ifdef __cplusplus
extern "C" {
#endif

/* Code: payload is data and metadata, 65Z/8 bytes; a codeword is 9Z bytes */
void cl_encode(const uint8_t *payload, uint8_t *codeword);
/* Encodes 66Z/8 information bytes as given (CRC field and shortened bits
   included), so a test can build a codeword with a wrong CRC */
void cl_encode_info(const uint8_t *info, uint8_t *codeword);
uint32_t cl_crc32(const uint8_t *buf, size_t len);
int cl_syndrome_weight(const uint8_t *codeword);

/* Scrambling and erased detection */
uint32_t cl_page_seed(unsigned die, unsigned block, unsigned page, unsigned page_type);
void cl_keystream(uint32_t seed, unsigned codeword_index, uint8_t *keystream);
unsigned cl_zero_count(const uint8_t *raw);
/* out = in ^ keystream over 9Z bytes; in place is allowed */
void cl_scramble(const uint8_t *in, const uint8_t *keystream, uint8_t *out);
/* Ones minus zeros over all N bits */
int32_t cl_ones_disparity(const uint8_t *raw);

/* LLR mapping: planes are 9Z bytes each (w1/w2 may be NULL for zero),
   table holds the eight LLRs of the mode, llr receives N values */
enum { CL_MODE_HARD = 0, CL_MODE_SOFT2 = 1, CL_MODE_SOFT3 = 2 };
void cl_llr_map(const uint8_t *h, const uint8_t *w1, const uint8_t *w2, unsigned mode,
                const int8_t table[8], const uint8_t *keystream, int8_t *llr);
extern const int8_t cl_llr_default[3][8];
/* A table register write is refused when any entry is -8 (or out of -8..7) */
int cl_llr_table_valid(const int8_t table[8]);

/* Fixed-point layered min-sum decoder; hard receives the decoded codeword
   packed like a codeword (9Z bytes) */
typedef struct {
  unsigned iterations;
  int converged;
} cl_dec_result_t;
void cl_decode(const int8_t *llr, unsigned iter_limit, uint8_t *hard, cl_dec_result_t *result);

/* Same decode with the final APP values (N entries, may be NULL) and an
   optional observer called after every layer with the APP array in column
   order */
typedef void (*cl_dec_observer_t)(void *context, unsigned iteration, unsigned layer,
                                  const int8_t *app);
void cl_decode_ex(const int8_t *llr, unsigned iter_limit, uint8_t *hard, cl_dec_result_t *result,
                  int8_t *app, cl_dec_observer_t observer, void *context);

/* Checks of cl_post on a decoded codeword; llr may be NULL, leaving the
   corrected count at zero */
typedef struct {
  int syndrome_zero;
  int crc_ok;
  int shortened_ok;
  unsigned corrected;
} cl_post_check_t;
void cl_post_check(const uint8_t *hard, const int8_t *llr, cl_post_check_t *check);

enum {
  CL_POST_DELIVERED = 0,
  CL_POST_ITER_LIMIT = 2,
  CL_POST_MISCORRECTION = 3,
  CL_POST_MEMORY = 4
};
/* Outcome of cl_post for a check result */
unsigned cl_post_outcome(const cl_post_check_t *check);

/* Read levels of a page type (level l is V(l+1)); returns the count */
unsigned cl_page_levels(unsigned page_type, unsigned levels[3]);
/* Offset vector with delta added to the page's levels, saturated to int8 */
void cl_offsets_shift(const int8_t center[CL_LEVELS], unsigned page_type, int delta,
                      int8_t out[CL_LEVELS]);

/* Soft planes from the five soft senses (center, -1, +1, -2, +2 steps);
   minus2/plus2 may be NULL for a 2-bit index (w2 not written) */
void cl_soft_planes(const uint8_t *center, const uint8_t *minus1, const uint8_t *plus1,
                    const uint8_t *minus2, const uint8_t *plus2, uint8_t *h, uint8_t *w1,
                    uint8_t *w2);
/* Soft index {h, w1, w2} of bit i */
unsigned cl_soft_index(const uint8_t *h, const uint8_t *w1, const uint8_t *w2, unsigned mode,
                       unsigned bit);

/* Valley search. Position k (0 to 6) of the sweep of level slot j of the
   page reads with that level at center + (k - 3) x sweep step */
#define CL_SWEEP_POSITIONS 7
#define CL_SWEEP_BINS (CL_SWEEP_POSITIONS - 1)
int cl_saturate_offset(int value);
void cl_valley_sweep_offsets(const int8_t center[CL_LEVELS], unsigned page_type, unsigned slot,
                             unsigned position, unsigned sweep_step, int8_t out[CL_LEVELS]);
/* Best offset of one level from the ones counts of its seven sweep reads;
   bins, smoothed and bin (may be NULL) report the intermediate values */
int cl_valley_level(const uint32_t ones[CL_SWEEP_POSITIONS], int center, unsigned sweep_step,
                    uint32_t bins[CL_SWEEP_BINS], uint32_t smoothed[CL_SWEEP_BINS],
                    unsigned *bin);
/* Best vector: the page's levels from their sweeps, the other levels kept */
void cl_valley_search(const int8_t center[CL_LEVELS], unsigned page_type, unsigned sweep_step,
                      const uint32_t ones[3][CL_SWEEP_POSITIONS], int8_t best[CL_LEVELS]);
uint32_t cl_ones_count(const uint8_t *raw);

/* XOR rebuild over descrambled codewords of the stripe, with the codeword
   of an all-zero payload added when count is even */
void cl_xor_rebuild(const uint8_t *const *members, unsigned count, uint8_t *target);

#ifdef __cplusplus
}
#endif

#endif
