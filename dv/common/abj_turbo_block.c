#include <math.h>
#include <stddef.h>
#include <stdint.h>

#include "abj_model_fe.h"
#include "abj_model_turbo.h"

/* BLOCK INPUTS
   Random information bits with the selected CRC, the LTE encoder, BPSK over
   AWGN at snr_centi_db (1/sigma^2 in hundredths of a dB) and LLR bytes at
   4 units per natural-log unit. A large SNR gives clean +-127 values.
   Writes 3 (K + 4) bytes at addr and the K/8 sent bytes at sent_addr. */

static uint64_t noise_state;

static double uniform(void) {
  noise_state ^= noise_state >> 12;
  noise_state ^= noise_state << 25;
  noise_state ^= noise_state >> 27;
  return ((double)((noise_state * 0x2545F4914F6CDD1Dull) >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(void) {
  return sqrt(-2.0 * log(uniform())) * cos(6.283185307179586 * uniform());
}

int abj_turbo_block(int k, int f1, int f2, int crc_sel, int seed, int snr_centi_db,
                    int64_t addr, int64_t sent_addr) {
  static uint8_t bits[ABJ_TURBO_MAX_K];
  static uint8_t streams[3][ABJ_TURBO_STREAM(ABJ_TURBO_MAX_K)];
  if (abj_model_turbo_qpp(k, NULL, NULL) != ABJ_TURBO_OK) return -1;
  noise_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed << 20) ^ (uint64_t)k;
  for (int i = 0; i < 4; i++) (void)uniform();
  for (int i = 0; i < k; i++) bits[i] = uniform() < 0.5;
  if (crc_sel != ABJ_TURBO_CRC_NONE && abj_model_turbo_crc_attach(crc_sel, bits, k) != 0) return -1;
  if (abj_model_turbo_encode(k, f1, f2, bits, streams[0], streams[1], streams[2]) != 0) return -1;

  double sigma2 = pow(10.0, -snr_centi_db / 1000.0);
  int n = ABJ_TURBO_STREAM(k);
  for (int s = 0; s < 3; s++) {
    for (int i = 0; i < n; i++) {
      double received = 1.0 - 2.0 * streams[s][i] + sqrt(sigma2) * gaussian();
      double llr = rint(2.0 * received / sigma2 * 4.0);
      if (llr > 127.0) llr = 127.0;
      if (llr < -128.0) llr = -128.0;
      abj_mem_write8(addr + (int64_t)s * n + i, (int)llr & 0xFF);
    }
  }
  for (int b = 0; b < k / 8; b++) {
    int byte = 0;
    for (int i = 0; i < 8; i++) byte |= bits[8 * b + i] << (7 - i);
    abj_mem_write8(sent_addr + b, byte);
  }
  return 0;
}
