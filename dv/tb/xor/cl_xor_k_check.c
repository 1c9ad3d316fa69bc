/* The generated XOR rebuild constant K against the C model's encoder */
#include <stdio.h>
#include <string.h>

#include "cl_code.h"
#include "cl_model.h"

int main(void)
{
  static uint8_t zero[CL_PAYLOAD_BYTES], constant[CL_CW_BYTES];
  cl_post_check_t check;
  int failures = 0;

  cl_encode(zero, constant);
  if (sizeof CL_XOR_K != CL_CW_BYTES || memcmp(constant, CL_XOR_K, CL_CW_BYTES) != 0) {
    printf("FAIL generated K differs from cl_encode of a zero payload\n");
    failures++;
  }
  cl_post_check(CL_XOR_K, NULL, &check);
  if (!check.syndrome_zero || !check.crc_ok || !check.shortened_ok) {
    printf("FAIL generated K does not pass cl_post_check\n");
    failures++;
  }
  if (cl_syndrome_weight(CL_XOR_K) != 0) {
    printf("FAIL generated K has a non-zero syndrome\n");
    failures++;
  }
  printf("xor K check, Z = %d: %s\n", CL_Z, failures ? "FAIL" : "PASS");
  return failures != 0;
}
