/* Directed self-test of the bit-exact model, and its agreement with the double model */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cec_model.h"
#include "cec_model_double.h"

#define MODE_TRAIN 1
#define MODE_DATA 2
#define FREEZE_EC 1
#define FREEZE_FF 2
#define FREEZE_FB 4
#define PERIOD 1536
#define UNIT_CURSOR 0x400000
#define WORD_MASK 0xffffff

static int passed;
static int failed;

static void check(int ok, const char *what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", what);
  }
}

static void check_int(long long got, long long want, const char *what) {
  if (got == want) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got %lld, want %lld\n", what, got, want);
  }
}

static void check_array(const int *got, const int *want, int count, const char *what) {
  int i;
  char label[160];
  for (i = 0; i < count; i++) {
    snprintf(label, sizeof(label), "%s[%d]", what, i);
    check_int(got[i], want[i], label);
  }
}

static int word24(int value) { return value & WORD_MASK; }

/* Rounding and saturation */

static void test_rnd_sat(void) {
  int clamped;

  check_int(cec_model_rnd(5, 1), 3, "rnd(5,1)");
  check_int(cec_model_rnd(3, 1), 2, "rnd(3,1) tie rounds up");
  check_int(cec_model_rnd(-3, 1), -1, "rnd(-3,1) tie rounds up");
  check_int(cec_model_rnd(-5, 1), -2, "rnd(-5,1)");
  check_int(cec_model_rnd(-6, 2), -1, "rnd(-6,2) tie rounds up");
  check_int(cec_model_rnd(-7, 2), -2, "rnd(-7,2)");
  check_int(cec_model_rnd(6, 2), 2, "rnd(6,2) tie rounds up");
  check_int(cec_model_rnd(-123, 0), -123, "rnd(v,0) = v");
  check_int(cec_model_rnd(-(1LL << 39), 12), -(1LL << 27), "rnd of the 40-bit minimum");

  /* update rounding, half to even */
  check_int(cec_model_rnd_even(3, 1), 2, "rnde(3,1) tie goes to 2");
  check_int(cec_model_rnd_even(5, 1), 2, "rnde(5,1) tie goes to 2");
  check_int(cec_model_rnd_even(-3, 1), -2, "rnde(-3,1) tie goes to -2");
  check_int(cec_model_rnd_even(-5, 1), -2, "rnde(-5,1) tie goes to -2");
  check_int(cec_model_rnd_even(6, 2), 2, "rnde(6,2) tie goes to 2");
  check_int(cec_model_rnd_even(10, 2), 2, "rnde(10,2) tie goes to 2");
  check_int(cec_model_rnd_even(7, 2), 2, "rnde(7,2) above the tie");
  check_int(cec_model_rnd_even(9, 2), 2, "rnde(9,2) below the tie");
  check_int(cec_model_rnd_even(-7, 2), -2, "rnde(-7,2)");
  check_int(cec_model_rnd_even(-9, 2), -2, "rnde(-9,2)");
  check_int(cec_model_rnd_even(1, 1), 0, "rnde(1,1) tie goes to 0");
  check_int(cec_model_rnd_even(-1, 1), 0, "rnde(-1,1) tie goes to 0");
  check_int(cec_model_rnd_even(-123, 0), -123, "rnde(v,0) = v");
  check_int(cec_model_rnd_even(1LL << 34, 35), 0, "rnde(2^34, 35) tie goes to 0");
  check_int(cec_model_rnd_even(3LL << 34, 35), 2, "rnde(3 x 2^34, 35) tie goes to 2");
  check_int(cec_model_rnd_even(-(1LL << 39), 35), -16, "rnde of the 40-bit minimum");

  clamped = 0;
  check_int(cec_model_sat(8388607, 24, &clamped), 8388607, "sat 24 at max");
  check_int(clamped, 0, "sat 24 at max does not clamp");
  check_int(cec_model_sat(8388608, 24, &clamped), 8388607, "sat 24 above max");
  check_int(clamped, 1, "sat 24 above max clamps");
  clamped = 0;
  check_int(cec_model_sat(-8388608, 24, &clamped), -8388608, "sat 24 at min");
  check_int(clamped, 0, "sat 24 at min does not clamp");
  check_int(cec_model_sat(-8388609, 24, &clamped), -8388608, "sat 24 below min");
  check_int(clamped, 1, "sat 24 below min clamps");
  clamped = 0;
  check_int(cec_model_sat(524288, 20, &clamped), 524287, "sat 20 (eg) above max");
  check_int(clamped, 1, "sat 20 clamps");
  clamped = 0;
  check_int(cec_model_sat(-32769, 16, &clamped), -32768, "sat 16 (soft) below min");
  check_int(clamped, 1, "sat 16 clamps");
}

/* Slicer: q = 2 * (y >> 17) + 1 within +-(M-1), y in Q7.16 */

static void test_slicer(void) {
  const long long one = 65536;

  check_int(cec_model_slice(0, 0), 1, "y = 0 decides +1");
  check_int(cec_model_slice(-1, 0), -1, "y = -2^-16 decides -1");
  check_int(cec_model_slice(2 * one, 0), 3, "y = 2.0 tie decides 3");
  check_int(cec_model_slice(2 * one - 1, 0), 1, "y just below 2.0 decides 1");
  check_int(cec_model_slice(-2 * one, 0), -1, "y = -2.0 tie decides -1");
  check_int(cec_model_slice(-2 * one - 1, 0), -3, "y just below -2.0 decides -3");

  check_int(cec_model_slice(4 * one, 0), 3, "PAM-4 clamps 5 to 3");
  check_int(cec_model_slice(-4 * one, 0), -3, "PAM-4 at -4.0 decides -3");
  check_int(cec_model_slice(-8388608, 0), -3, "PAM-4 clamps the most negative y");

  check_int(cec_model_slice(6 * one, 1), 7, "PAM-8 at 6.0 decides 7");
  check_int(cec_model_slice(8 * one, 1), 7, "PAM-8 clamps 9 to 7");
  check_int(cec_model_slice(-6 * one, 1), -5, "PAM-8 tie at -6.0 decides -5");
  check_int(cec_model_slice(-6 * one - 1, 1), -7, "PAM-8 just below -6.0 decides -7");

  check_int(cec_model_slice(14 * one, 2), 15, "PAM-16 at 14.0 decides 15");
  check_int(cec_model_slice(16 * one, 2), 15, "PAM-16 clamps 17 to 15");
  check_int(cec_model_slice(-14 * one, 2), -13, "PAM-16 tie at -14.0 decides -13");
  check_int(cec_model_slice(-14 * one - 1, 2), -15, "PAM-16 just below -14.0 decides -15");

  check_int(cec_model_slice(30 * one, 3), 31, "PAM-32 at 30.0 decides 31");
  check_int(cec_model_slice(8388607, 3), 31, "PAM-32 clamps 127 to 31");
  check_int(cec_model_slice(-8388608, 3), -31, "PAM-32 clamps -127 to -31");
}

/* Row format: the four worked examples */

static int kind_at(int nec, int nff, int nfb, int row, int word, int *index) {
  return cec_model_word_tap(nec, nff, nfb, 8 * row + word, index);
}

static void check_word(int nec, int nff, int nfb, int row, int word, int kind, int index) {
  int got_index = -2;
  int got_kind = kind_at(nec, nff, nfb, row, word, &got_index);
  char label[120];

  snprintf(label, sizeof(label), "(%d, %d, %d) row %d word %d", nec, nff, nfb, row, word);
  check(got_kind == kind && (kind == CEC_MODEL_KIND_PAD || got_index == index), label);
  if (got_kind != kind || (kind != CEC_MODEL_KIND_PAD && got_index != index))
    printf("     kind %d index %d, want kind %d index %d\n", got_kind, got_index, kind, index);
}

/* Every tap of every filter sits in exactly one word of the region */
static void check_complete(int nec, int nff, int nfb) {
  int seen_ec[256] = {0}, seen_ff[48] = {0}, seen_fb[17] = {0};
  int rows = cec_model_rows(nec, nff, nfb);
  int offset, index, ok = 1, i;
  char label[120];

  for (offset = 0; offset < 8 * rows; offset++) {
    switch (cec_model_word_tap(nec, nff, nfb, offset, &index)) {
      case CEC_MODEL_KIND_EC: seen_ec[index]++; break;
      case CEC_MODEL_KIND_FF: seen_ff[index]++; break;
      case CEC_MODEL_KIND_FB: seen_fb[index]++; break;
      default: break;
    }
  }
  for (i = 0; i < nec; i++) ok &= seen_ec[i] == 1;
  for (i = 0; i < nff; i++) ok &= seen_ff[i] == 1;
  for (i = 1; i <= nfb; i++) ok &= seen_fb[i] == 1;
  snprintf(label, sizeof(label), "(%d, %d, %d) places every tap exactly once", nec, nff, nfb);
  check(ok, label);
}

static void test_rows(void) {
  int row, word;

  /* (80, 24, 8): R 14, 112 words */
  check_int(cec_model_rows(80, 24, 8), 14, "R of (80, 24, 8)");
  check_int(16 * ((cec_model_rows(80, 24, 8) + 1) / 2), 112, "reserved words of (80, 24, 8)");
  check_word(80, 24, 8, 0, 0, CEC_MODEL_KIND_EC, 0);
  check_word(80, 24, 8, 11, 5, CEC_MODEL_KIND_EC, 71);
  check_word(80, 24, 8, 11, 7, CEC_MODEL_KIND_FF, 23);
  check_word(80, 24, 8, 12, 0, CEC_MODEL_KIND_EC, 72);
  check_word(80, 24, 8, 12, 5, CEC_MODEL_KIND_EC, 77);
  check_word(80, 24, 8, 12, 6, CEC_MODEL_KIND_FB, 1);
  check_word(80, 24, 8, 12, 7, CEC_MODEL_KIND_FB, 2);
  check_word(80, 24, 8, 13, 0, CEC_MODEL_KIND_EC, 78);
  check_word(80, 24, 8, 13, 1, CEC_MODEL_KIND_EC, 79);
  for (word = 2; word < 8; word++) check_word(80, 24, 8, 13, word, CEC_MODEL_KIND_FB, word + 1);
  check_complete(80, 24, 8);

  /* (16, 48, 0): R 24, 192 words */
  check_int(cec_model_rows(16, 48, 0), 24, "R of (16, 48, 0)");
  check_int(16 * ((cec_model_rows(16, 48, 0) + 1) / 2), 192, "reserved words of (16, 48, 0)");
  check_word(16, 48, 0, 2, 3, CEC_MODEL_KIND_EC, 15);
  check_word(16, 48, 0, 2, 4, CEC_MODEL_KIND_PAD, 0);
  check_word(16, 48, 0, 2, 5, CEC_MODEL_KIND_PAD, 0);
  for (row = 3; row < 24; row++) {
    for (word = 0; word < 6; word++) check_word(16, 48, 0, row, word, CEC_MODEL_KIND_PAD, 0);
    check_word(16, 48, 0, row, 6, CEC_MODEL_KIND_FF, 2 * row);
    check_word(16, 48, 0, row, 7, CEC_MODEL_KIND_FF, 2 * row + 1);
  }
  check_complete(16, 48, 0);

  /* (256, 8, 0): R 43, 352 words */
  check_int(cec_model_rows(256, 8, 0), 43, "R of (256, 8, 0)");
  check_int(16 * ((cec_model_rows(256, 8, 0) + 1) / 2), 352, "reserved words of (256, 8, 0)");
  check_word(256, 8, 0, 3, 7, CEC_MODEL_KIND_FF, 7);
  for (row = 4; row < 42; row++) {
    check_word(256, 8, 0, row, 0, CEC_MODEL_KIND_EC, 6 * row);
    check_word(256, 8, 0, row, 5, CEC_MODEL_KIND_EC, 6 * row + 5);
    check_word(256, 8, 0, row, 6, CEC_MODEL_KIND_PAD, 0);
    check_word(256, 8, 0, row, 7, CEC_MODEL_KIND_PAD, 0);
  }
  check_word(256, 8, 0, 42, 3, CEC_MODEL_KIND_EC, 255);
  check_word(256, 8, 0, 42, 4, CEC_MODEL_KIND_PAD, 0);
  check_word(256, 8, 0, 42, 5, CEC_MODEL_KIND_PAD, 0);
  check_complete(256, 8, 0);

  /* (48, 48, 16): R 24, 192 words */
  check_int(cec_model_rows(48, 48, 16), 24, "R of (48, 48, 16)");
  check_int(16 * ((cec_model_rows(48, 48, 16) + 1) / 2), 192, "reserved words of (48, 48, 16)");
  for (word = 0; word < 6; word++) {
    check_word(48, 48, 16, 8, word, CEC_MODEL_KIND_FB, word + 1);
    check_word(48, 48, 16, 9, word, CEC_MODEL_KIND_FB, word + 7);
  }
  for (word = 0; word < 4; word++) check_word(48, 48, 16, 10, word, CEC_MODEL_KIND_FB, word + 13);
  check_word(48, 48, 16, 10, 4, CEC_MODEL_KIND_PAD, 0);
  check_word(48, 48, 16, 10, 5, CEC_MODEL_KIND_PAD, 0);
  check_word(48, 48, 16, 10, 6, CEC_MODEL_KIND_FF, 20);
  check_word(48, 48, 16, 23, 0, CEC_MODEL_KIND_PAD, 0);
  check_complete(48, 48, 16);
}

/* One coefficient update: c' = sat(c - leak + sign * rnde(G, step), 24) */

static void test_lms_word(void) {
  int sat = -1;

  check_int(cec_model_lms_word(0x100000, 1000, 4, 0, 1, 0, &sat), 1048576 + 62, "word + rnde(1000, 4), 62.5 goes to 62");
  check_int(sat, 0, "no saturation");
  check_int(cec_model_lms_word(0x100000, 1000, 4, 3, 1, 0, &sat), 1048576 - 131072 + 62, "leak 3 and step 4");
  check_int(cec_model_lms_word(word24(-1000), 40, 3, 2, -1, 0, &sat), -1000 + 250 - 5,
            "negative word, leak 2, sign -1, step 3");
  check_int(cec_model_lms_word(word24(-5), 0, 0, 1, 1, 0, &sat), -2, "leak of -5 >> 1 is -3");
  check_int(cec_model_lms_word(0, -24, 4, 0, 1, 0, &sat), -2, "rnde(-24, 4), -1.5 goes to -2");
  check_int(cec_model_lms_word(0, -8, 4, 0, 1, 0, &sat), 0, "rnde(-8, 4), -0.5 goes to 0");
  check_int(cec_model_lms_word(0, 8, 4, 0, 1, 0, &sat), 0, "rnde(8, 4), 0.5 goes to 0");
  check_int(cec_model_lms_word(0, 24, 4, 0, 1, 0, &sat), 2, "rnde(24, 4), 1.5 goes to 2");
  check_int(cec_model_lms_word(0, 25, 4, 0, 1, 0, &sat), 2, "rnde(25, 4) above the tie");
  check_int(cec_model_lms_word(0, 23, 4, 0, 1, 0, &sat), 1, "rnde(23, 4) below the tie");
  check_int(cec_model_lms_word(100, 24, 4, 0, -1, 0, &sat), 98, "sign -1 subtracts rnde(24, 4)");
  check_int(cec_model_lms_word(0x100000, -1942, 5, 10, 1, 0, &sat), 1048576 - 1024 - 61, "leak 10 and step 5");

  check_int(cec_model_lms_word(8388600, 1 << 20, 0, 0, 1, 0, &sat), 8388607, "positive saturation");
  check_int(sat, 1, "positive saturation flagged");
  check_int(cec_model_lms_word(word24(-8388600), 100, 0, 0, -1, 0, &sat), -8388608, "negative saturation");
  check_int(sat, 1, "negative saturation flagged");

  check_int(cec_model_lms_word(1000, 1000000, 0, 0, 1, 1, &sat), 1000, "no gradient keeps the word");
  check_int(sat, 0, "no gradient, no saturation");
  check_int(cec_model_lms_word(1024, 1000000, 0, 2, 1, 1, &sat), 768, "no gradient still leaks");
}

/* Tiny echo: h0 = 2^20 and h1 = -2^19 at Nec 16, unit cursor, PAM-4, D = 1 */

static const int two_tap_tx0[8] = {3, -1, 1, -3, 3, 3, -1, 1};
static const int two_tap_tx1[8] = {-3, 1, 1, -1, 3, -3, 1, -1};

/* PAM-4 echo words are in full scale per two levels, so rx is the echo
   2048 x(n) - 1024 x(n-1) plus delta = {5, -3, 0, 200, -64, -65, 1, -1}. */
static const int two_tap_rx0[8] = {6149, -5123, 3072, -6968, 9152, 3007, -5119, 3071};

static void two_tap_setup(int port, int base, int ec_start, int ec_final, int gear_interval, int leak) {
  int offset;
  for (offset = 0; offset < 8 * cec_model_rows(16, 8, 0); offset++) cec_model_pool_write(base + offset, 0);
  cec_model_pool_write(base + 0, 0x100000);
  cec_model_pool_write(base + 1, word24(-0x80000));
  cec_model_pool_write(base + 6, UNIT_CURSOR);
  cec_model_configure(port, PERIOD, 16, 8, 0, base, MODE_TRAIN, 0, 0, FREEZE_FF, ec_start, ec_final, 14, 18, 10, 14,
                      gear_interval, leak, 256);
}

static void test_two_tap(void) {
  const int zero[8] = {0};
  /* z = 32 delta, y = gz = 2 delta, soft = rnd(2 delta, 8), q = sign of y */
  const int want_z0[8] = {160, -96, 0, 6400, -2048, -2080, 32, -32};
  const int want_est0[8] = {196608, -163840, 98304, -229376, 294912, 98304, -163840, 98304};
  const int want_dec0[8] = {1, -1, 1, 1, -1, -1, 1, -1};
  const int want_soft0[8] = {0, 0, 0, 2, 0, -1, 0, 0};
  const int want_user0[8] = {64, 64, 64, 64, 64, 64, 64, 64};
  int dec[8], soft[8], user[8], z[8], est[8];
  int tx2[8] = {1, 1, 1, 1, 1, 1, 1, 1};

  cec_model_init();
  two_tap_setup(0, 0, 4, 4, 0, 0);
  cec_model_pool_write(20, 0x123456);

  /* block 0: no gradient */
  cec_model_block(0, two_tap_rx0, two_tap_tx0, dec, soft, user);
  cec_model_last_z(0, z, est);
  check_array(z, want_z0, 8, "two-tap block 0 z");
  check_array(est, want_est0, 8, "two-tap block 0 est");
  check_array(dec, want_dec0, 8, "two-tap block 0 decision");
  check_array(soft, want_soft0, 8, "two-tap block 0 soft");
  check_array(user, want_user0, 8, "two-tap block 0 user");
  check_int(cec_model_pool_read(0), 0x100000, "h0 unchanged by the first slot");
  check_int(cec_model_pool_read(1), word24(-0x80000), "h1 unchanged by the first slot");

  /* block 1 filters with the old words: est(0) = -3 * 65536 + 1 * -32768 */
  cec_model_block(0, zero, two_tap_tx1, dec, soft, user);
  cec_model_last_z(0, z, est);
  check_int(est[0], -229376, "two-tap block 1 est(0) uses the words before the update");
  check_int(z[0], 229376, "two-tap block 1 z(0)");
  check_int(user[0], 65, "two-tap block 1 sequence number");

  /* slot 1 update, G over eg = 2 delta of block 0, step 4 plus P + 1 */
  check_int(cec_model_pool_read(0), 1048576 - 61, "h0 after slot 1 (G = -1942)");
  check_int(cec_model_pool_read(1), word24(-524288 + 12), "h1 after slot 1 (G = 384)");
  check_int(cec_model_pool_read(2), word24(-4), "h2 after slot 1 (G = -138)");
  check_int(cec_model_pool_read(3), 37, "h3 after slot 1 (G = 1186)");
  check_int(cec_model_pool_read(4), word24(-8), "h4 after slot 1 (G = -246)");
  check_int(cec_model_pool_read(5), word24(-12), "h5 after slot 1 (G = -394)");
  check_int(cec_model_pool_read(8), 0, "h6 after slot 1 (G = 8)");
  check_int(cec_model_pool_read(9), 0, "h7 after slot 1 (G = -6)");
  check_int(cec_model_pool_read(6), UNIT_CURSOR, "frozen f0 not written");
  check_int(cec_model_pool_read(20), 0x123456, "padding not written");

  /* block 2 uses the updated words: 65532 + 32768 - 1 - 6 - 3 + 1 = 98291 */
  tx2[0] = 1;
  cec_model_block(0, zero, tx2, dec, soft, user);
  cec_model_last_z(0, z, est);
  check_int(est[0], 98291, "two-tap block 2 est(0) uses the updated words");
  check_int(z[0], -98291, "two-tap block 2 z(0)");
  check_int(cec_model_flags(0), 0, "two-tap run sets no flag");

  /* Leakage 10, steps 4 to 5 with interval 1: slot 0 leaks only, slot 1 shifts by 5 + 1. */
  cec_model_init();
  two_tap_setup(1, 512, 4, 5, 1, 10);
  cec_model_pool_write(512 + 20, 0x123456);
  cec_model_block(1, two_tap_rx0, two_tap_tx0, dec, soft, user);
  cec_model_last_z(1, z, est);
  check_array(z, want_z0, 8, "leaky block 0 z (words as read)");
  check_int(cec_model_pool_read(512), 1048576 - 1024, "h0 leaks in the first slot");
  check_int(cec_model_pool_read(513), word24(-524288 + 512), "h1 leaks in the first slot");
  check_int(cec_model_gear(1), 1, "gear offset 1 after one block at interval 1");
  cec_model_block(1, zero, two_tap_tx1, dec, soft, user);
  check_int(cec_model_pool_read(512), 1047552 - 1023 - 30, "h0 after slot 1, leak 10, step 5");
  check_int(cec_model_pool_read(513), word24(-523776 + 512 + 6), "h1 after slot 1, leak 10, step 5");
  check_int(cec_model_pool_read(512 + 6), UNIT_CURSOR, "frozen f0 does not leak");
  check_int(cec_model_pool_read(512 + 20), 0x123456, "padding does not leak");
}

/* Slots that apply no gradient */

static void test_no_gradient(void) {
  const int zero[8] = {0};
  int clipped_rx[8];
  int dec[8], soft[8], user[8], z[8], est[8], first_z[8];
  int s;

  /* new configuration of a running port */
  cec_model_init();
  two_tap_setup(2, 0, 4, 4, 0, 0);
  cec_model_block(2, two_tap_rx0, two_tap_tx0, dec, soft, user);
  two_tap_setup(2, 0, 4, 4, 0, 0);
  cec_model_block(2, zero, two_tap_tx1, dec, soft, user);
  check_int(cec_model_pool_read(0), 0x100000, "no gradient in the first slot of a new configuration");
  check_int(user[0], 64 | 1, "sequence continues over a new configuration");

  /* dropped block */
  cec_model_init();
  two_tap_setup(3, 0, 4, 4, 0, 0);
  cec_model_block(3, two_tap_rx0, two_tap_tx0, dec, soft, user);
  cec_model_drop(3, two_tap_rx0, two_tap_tx0);
  check_int(cec_model_pool_read(0), 0x100000, "a drop does not touch the pool");
  cec_model_block(3, zero, two_tap_tx1, dec, soft, user);
  check_int(cec_model_pool_read(0), 0x100000, "no gradient after a dropped block");
  check_int(user[0], 64 | 2, "sequence counts the dropped block");
  check_int(cec_model_flags(3), CEC_MODEL_FLAG_OVERRUN, "drop sets the overrun flag");
  cec_model_block(3, zero, two_tap_tx1, dec, soft, user);
  check(cec_model_pool_read(0) != 0x100000, "gradient resumes one slot after the drop");

  /* The dropped block's symbols are in the history: est(0) = -3 * 65536 + 1 * -32768. */
  cec_model_init();
  two_tap_setup(3, 0, 4, 4, 0, 0);
  cec_model_drop(3, two_tap_rx0, two_tap_tx0);
  cec_model_block(3, zero, two_tap_tx1, dec, soft, user);
  cec_model_last_z(3, z, est);
  check_int(est[0], -229376, "history holds the dropped block");

  /* clipped block */
  cec_model_init();
  two_tap_setup(4, 0, 4, 4, 0, 0);
  memcpy(clipped_rx, two_tap_rx0, sizeof(clipped_rx));
  clipped_rx[2] = -32768;
  cec_model_block(4, clipped_rx, two_tap_tx0, dec, soft, user);
  for (s = 0; s < 8; s++) check_int(user[s] & 16, 16, "clip bit on every beat of a clipped block");
  check_int(cec_model_flags(4), CEC_MODEL_FLAG_CLIP, "clipped block sets the clip flag");
  cec_model_block(4, zero, two_tap_tx1, dec, soft, user);
  check_int(user[0] & 16, 16, "clip bit held on the next block");
  check_int(cec_model_pool_read(0), 0x100000, "no gradient after a clipped block");
  cec_model_clear_flags(4, CEC_MODEL_FLAG_CLIP);
  check_int(cec_model_flags(4), 0, "clip flag clears");

  /* re-enable clears history and decisions */
  cec_model_init();
  two_tap_setup(5, 0, 4, 4, 0, 0);
  cec_model_block(5, two_tap_rx0, two_tap_tx0, dec, soft, user);
  cec_model_last_z(5, first_z, est);
  cec_model_block(5, two_tap_rx0, two_tap_tx0, dec, soft, user);
  cec_model_configure(5, PERIOD, 16, 8, 0, 0, 0, 0, 0, 0, 4, 4, 14, 18, 10, 14, 0, 0, 256);
  two_tap_setup(5, 0, 4, 4, 0, 0);
  cec_model_block(5, two_tap_rx0, two_tap_tx0, dec, soft, user);
  cec_model_last_z(5, z, est);
  check_array(z, first_z, 8, "after re-enable, history before enable reads zero");
  check_int(user[0] & 15, 0, "after re-enable the block number restarts");
}

/* Data mode: one feedback tap b1 = 0.5, gain 16.0, PAM-4, all filters frozen */

static void test_feedback(void) {
  const int rx[8] = {6144, -2048, 4096, 1024, -8192, 0, 3000, -1};
  const int tx[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  const int zero[8] = {0};
  /* y = 32 r - 32768 d(n-1) */
  const int want_dec[8] = {3, -3, 3, -1, -3, 1, 1, -1};
  const int want_soft[8] = {768, -640, 896, -256, -896, 384, 247, -128};
  int dec[8], soft[8], user[8], offset, index;

  cec_model_init();
  for (offset = 0; offset < 8 * cec_model_rows(16, 8, 1); offset++) {
    int kind = cec_model_word_tap(16, 8, 1, offset, &index);
    if (kind == CEC_MODEL_KIND_FF && index == 0) cec_model_pool_write(64 + offset, UNIT_CURSOR);
    if (kind == CEC_MODEL_KIND_FB && index == 1) cec_model_pool_write(64 + offset, 0x200000);
  }
  cec_model_configure(6, PERIOD, 16, 8, 1, 64, MODE_DATA, 0, 1, FREEZE_EC | FREEZE_FF | FREEZE_FB, 7, 12, 14, 18, 10,
                      14, 1024, 0, 4096);
  cec_model_block(6, rx, tx, dec, soft, user);
  check_array(dec, want_dec, 8, "feedback decisions");
  check_array(soft, want_soft, 8, "feedback soft values");
  check_int(user[0], 0, "data mode beat user");

  /* the next block sees d(7) = -1: y(0) = 0 + 0.5 */
  cec_model_block(6, zero, tx, dec, soft, user);
  check_int(soft[0], 128, "stored decision of the last symbol feeds the next block");
  check_int(dec[0], 1, "decision from the fed-back level");

  /* same symbols in echo training: no decision is stored */
  cec_model_configure(6, PERIOD, 16, 8, 1, 64, MODE_TRAIN, 0, 1, 7, 7, 12, 14, 18, 10, 14, 1024, 0, 4096);
  cec_model_block(6, rx, tx, dec, soft, user);
  cec_model_block(6, rx, tx, dec, soft, user);
  check_int(soft[1], -256, "training stores zero decisions, y(1) = gz(1)");
  check_int(dec[0], 3, "training still slices");
  check_int(user[0], 64 | 3, "training beat user");
}

/* Saturation of gz, y, e, eg and soft */

static void test_saturation(void) {
  const int rx[8] = {32000, 0, 0, 0, 0, 0, 0, 0};
  const int tx[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  int dec[8], soft[8], user[8];

  cec_model_init();
  cec_model_pool_write(6, UNIT_CURSOR);
  cec_model_configure(7, PERIOD, 16, 8, 0, 0, MODE_TRAIN, 3, 1, 7, 7, 12, 14, 18, 10, 14, 1024, 0, 0x3ffff);
  cec_model_block(7, rx, tx, dec, soft, user);
  check_int(soft[0], 32767, "saturated soft value");
  check_int(dec[0], 31, "saturated y decides the top level");
  check_int(user[0], 64 | 32, "sat bit on the saturated symbol");
  check_int(user[1], 64, "no sat bit on a clean symbol");
  check_int(cec_model_flags(7), CEC_MODEL_FLAG_SAT, "saturation flag");
  cec_model_clear_flags(7, CEC_MODEL_FLAG_SAT);
  check_int(cec_model_flags(7), 0, "saturation flag clears");
}

/* Gear offset: one step after every interval blocks, drops included, up to 31 */

static void test_gear(void) {
  const int zero[8] = {0};
  int dec[8], soft[8], user[8], k;
  int want[7] = {0, 0, 0, 1, 1, 1, 2};
  int got[7];

  cec_model_init();
  cec_model_configure(8, PERIOD, 16, 8, 0, 0, MODE_TRAIN, 0, 1, 7, 7, 12, 14, 18, 10, 14, 3, 0, 256);
  for (k = 0; k < 7; k++) {
    got[k] = cec_model_gear(8);
    if (k == 2)
      cec_model_drop(8, zero, zero);
    else
      cec_model_block(8, zero, zero, dec, soft, user);
  }
  check_array(got, want, 7, "gear offset by block");

  cec_model_configure(9, PERIOD, 16, 8, 0, 0, MODE_TRAIN, 0, 1, 7, 7, 12, 14, 18, 10, 14, 1, 0, 256);
  for (k = 0; k < 40; k++) cec_model_block(9, zero, zero, dec, soft, user);
  check_int(cec_model_gear(9), 31, "gear offset stops at 31");

  cec_model_configure(10, PERIOD, 16, 8, 0, 0, MODE_TRAIN, 0, 1, 7, 7, 12, 14, 18, 10, 14, 0, 0, 256);
  for (k = 0; k < 5; k++) cec_model_block(10, zero, zero, dec, soft, user);
  check_int(cec_model_gear(10), 0, "interval 0 keeps the gear offset at zero");
}

/* Monitors, with the block values worked out from Datapath, Monitors */
static int mon_config(int mse_avg, int res_avg, int fe_ratio, int conv_blocks, int conv_exp) {
  return mse_avg | res_avg << 4 | fe_ratio << 8 | conv_blocks << 12 | conv_exp << 24;
}

static int mon_train(int port, int restart, int clip, int z_value, int est_value, int *farend) {
  int z[8], est[8], eg[8] = {0}, s;
  for (s = 0; s < 8; s++) {
    z[s] = z_value;
    est[s] = est_value;
  }
  return cec_model_mon_block(port, restart, MODE_TRAIN, clip, z, est, eg, farend);
}

static int mon_data(int port, int eg_value) {
  int zero[8] = {0}, eg[8], s, farend;
  for (s = 0; s < 8; s++) eg[s] = eg_value;
  return cec_model_mon_block(port, 0, MODE_DATA, 0, zero, zero, eg, &farend);
}

static void test_monitors(void) {
  int farend, flags, k;
  int conv_flags[6], conv_words[6];
  const int want_conv_flags[6] = {0, 0, 0, 0, 16, 0};
  const int want_conv_words[6] = {0, 1 | 1 << 16, 1 | 2 << 16, 1 | 3 << 16, 1 | 4 << 16, 0};

  cec_model_init();

  /* 8 x 1000^2 >> 9 = 15625 and 8 x 2000^2 >> 9 = 62500; then z = 0 halves them with shift 1 */
  cec_model_mon_configure(0, mon_config(0, 1, 1, 0, 0));
  flags = mon_train(0, 1, 0, 1000, 2000, &farend);
  check_int(cec_model_mon_status(0, 0x18), 15625, "residual power of the first block");
  check_int(cec_model_mon_status(0, 0x1c), 62500, "estimate power of the first block");
  mon_train(0, 0, 0, 0, 0, &farend);
  check_int(cec_model_mon_status(0, 0x18), 7812, "residual power halved, 7812.5 rounded down");
  check_int(cec_model_mon_status(0, 0x1c), 31250, "estimate power halved");

  /* 8 x 8388607^2 >> 9 clamps at 2^32 - 1 */
  mon_train(0, 1, 0, 8388607, -8388608, &farend);
  check_int((unsigned)cec_model_mon_status(0, 0x18), 0xffffffffu, "residual power clamps");
  check_int((unsigned)cec_model_mon_status(0, 0x1c), 0xffffffffu, "estimate power clamps");

  /* Far end with FE_RATIO 1: 8 x 1415^2 >> 9 = 31284 > 2 x 15625, 8 x 1414^2 >> 9 = 31240 is not */
  mon_train(0, 1, 0, 1000, 0, &farend);
  for (k = 1; k < 15; k++) mon_train(0, 0, 0, 1000, 0, &farend);
  mon_train(1, 1, 0, 1000, 0, &farend);
  for (k = 1; k < 15; k++) mon_train(1, 0, 0, 1000, 0, &farend);
  flags = mon_train(1, 0, 0, 1415, 0, &farend);
  check(!farend && flags == 0, "no far-end mark before 16 blocks are averaged");
  mon_train(0, 0, 0, 1000, 0, &farend);
  flags = mon_train(0, 0, 0, 1415, 0, &farend);
  check(farend && flags == CEC_MODEL_FLAG_FAREND, "far-end mark above twice the average");
  check_int(cec_model_mon_status(0, 0x18), 15625, "a marked block leaves the average");
  check_int(cec_model_mon_marks(0), 1, "one marked block");
  flags = mon_train(0, 0, 0, 1414, 0, &farend);
  check(!farend && flags == 0, "no far-end mark at 31240");
  check_int(cec_model_mon_status(0, 0x18), 23432, "average moves halfway to 31240");
  flags = mon_train(0, 0, 1, 5000, 0, &farend);
  check(!farend && cec_model_mon_status(0, 0x18) == 23432, "a clipped block is neither marked nor averaged");
  cec_model_mon_drop(0, 1);
  check_int(cec_model_mon_status(0, 0x18), 0, "a restarting dropped block clears the state");

  /* MSE with shift 0 and a threshold of 2^10: 8 x 200^2 >> 9 = 625 is below, 8 x 500^2 >> 9 = 3906 is not */
  cec_model_mon_configure(2, mon_config(0, 0, 0, 4, 10));
  mon_train(2, 1, 0, 0, 0, &farend);
  mon_data(2, 500);
  check_int(cec_model_mon_status(2, 0x14), 3906, "MSE of the first data block");
  conv_words[0] = cec_model_mon_status(2, 0x20);
  conv_flags[0] = 0;
  for (k = 1; k < 5; k++) {
    conv_flags[k] = mon_data(2, 200);
    conv_words[k] = cec_model_mon_status(2, 0x20);
  }
  conv_flags[5] = mon_data(2, 500);
  conv_words[5] = cec_model_mon_status(2, 0x20);
  check_array(conv_flags, want_conv_flags, 6, "CONV flag by block");
  check_array(conv_words, want_conv_words, 6, "CONV word by block");
  check_int(cec_model_mon_status(2, 0x18), 0, "data blocks leave the residual power");
  check_int(cec_model_mon_status(2, 0x28), 0, "word 0x28 reads zero");
}

/* Loops after runs of dropped blocks. Unit cursor, gain 1.0, PAM-4: a sample of 16384 gives y = 0.5 level
   (soft 128, q 1) and 24576 gives y = 0.75 (soft 192, q 1). With m = sum of q(s) (256 q(s-1) - soft(s-1)),
   the first block (symbol -1 zero, symbols 0 to 6 at 128, symbol 7 at 192) gives 7 x 128 = 896. A block of
   16384 after it gives 896 + (256 - 192) = 960 with symbol -1 and 896 without, so A ends at 1856 or 1792. */

#define LOOP_PLL_ON (1 << 28)
#define LOOP_AFE_GAIN_ON (1 << 30)

static void loop_drop_setup(int port, int loop_word) {
  int offset;
  for (offset = 0; offset < 32; offset++) cec_model_pool_write(1024 + offset, 0);
  cec_model_pool_write(1024 + 6, UNIT_CURSOR);
  cec_model_configure(port, 1536, 16, 8, 0, 1024, 0, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  cec_model_loop_config(port, loop_word);
  cec_model_configure(port, 1536, 16, 8, 0, 1024, 2, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
}

static int loop_acc_after_drops(int drops) {
  const int zero[8] = {0};
  int first[8] = {16384, 16384, 16384, 16384, 16384, 16384, 16384, 24576};
  int plain[8] = {16384, 16384, 16384, 16384, 16384, 16384, 16384, 16384};
  int dec[8], soft[8], user[8], status[5];
  int k;

  /* KP = 0, KI = 31, THRESH = 31: A adds m of every block */
  loop_drop_setup(11, LOOP_PLL_ON | (31 << 5) | (31 << 15));
  cec_model_block(11, first, zero, dec, soft, user);
  for (k = 0; k < drops; k++) cec_model_drop(11, plain, zero);
  cec_model_block(11, plain, zero, dec, soft, user);
  cec_model_loop_status(11, status);
  return status[4];
}

static int gain_command_after_drops(int drops) {
  const int zero[8] = {0};
  int quiet[8] = {100, -100, 100, -100, 100, -100, 100, -100};
  int dec[8], soft[8], user[8];
  int k;

  /* AFE_GAIN_ON, RAW_LOW = 8, RAW_HIGH = 15: a peak of 0 asks for a step up in every block not held off */
  loop_drop_setup(12, LOOP_AFE_GAIN_ON | (8 << 20) | (15 << 24));
  cec_model_block(12, quiet, zero, dec, soft, user);
  check_int(cec_model_loop_command(12), 4, "block 0 steps the AFE gain up");
  for (k = 0; k < drops; k++) cec_model_drop(12, quiet, zero);
  cec_model_block(12, quiet, zero, dec, soft, user);
  return cec_model_loop_command(12) >> 2;
}

static void test_loop_drops(void) {
  cec_model_init();
  check_int(loop_acc_after_drops(0), 1856, "symbol -1 from the previous block");
  check_int(loop_acc_after_drops(1), 1792, "no symbol -1 after one drop");
  check_int(loop_acc_after_drops(15), 1792, "no symbol -1 after 15 drops");
  check_int(loop_acc_after_drops(16), 1792, "no stale symbol -1 after 16 drops (SEQ matches again)");
  check_int(loop_acc_after_drops(33), 1792, "no stale symbol -1 after 33 drops");
  check_int(gain_command_after_drops(0), 0, "block 1 is held off");
  check_int(gain_command_after_drops(1), 0, "block 2 after one drop is held off");
  check_int(gain_command_after_drops(2), 1, "block 3 after two drops steps again");
  check_int(gain_command_after_drops(15), 1, "no hold-off after 15 drops (SEQ distance 0)");
  check_int(gain_command_after_drops(16), 1, "no stale hold-off after 16 drops (SEQ distance 1)");
  check_int(gain_command_after_drops(17), 1, "no stale hold-off after 17 drops (SEQ distance 2)");
}

/* Phase loop hysteresis. KP = 0, KI = 31, THRESH = 10. Blocks of 16384 give m = 896 (first) and 1024, and
   blocks that alternate -16384 and 16384 give -1024. The later step of block 1 takes 512 out of A and leaves
   1408, so the step back needs two more blocks than it would if the whole threshold were taken out: block 3
   leaves -640 with no command, and block 4 reaches -1664, steps earlier and keeps -1152. */

static void test_loop_hysteresis(void) {
  const int zero[8] = {0};
  int plain[8] = {16384, 16384, 16384, 16384, 16384, 16384, 16384, 16384};
  int alternate[8] = {-16384, 16384, -16384, 16384, -16384, 16384, -16384, 16384};
  const int *input[5] = {plain, plain, alternate, alternate, alternate};
  const int want_acc[5] = {896, 1408, 384, -640, -1152};
  const int want_cmd[5] = {0, 1, 0, 0, 3};
  int dec[8], soft[8], user[8], status[5];
  int k;

  cec_model_init();
  loop_drop_setup(14, LOOP_PLL_ON | (31 << 5) | (10 << 15));
  for (k = 0; k < 5; k++) {
    char what[64];
    cec_model_block(14, input[k], zero, dec, soft, user);
    cec_model_loop_status(14, status);
    snprintf(what, sizeof(what), "hysteresis block %d: A", k);
    check_int(status[4], want_acc[k], what);
    snprintf(what, sizeof(what), "hysteresis block %d: phase command", k);
    check_int(cec_model_loop_command(14) & 3, want_cmd[k], what);
  }
  check_int(status[2] & 0xffff, 0, "hysteresis: PHASE_POS after one later and one earlier step");
}

/* Phase window, with the blocks of the hysteresis case: KP = 0, KI = 31, THRESH = 10, so a command takes 512
   out of A. Plain blocks add 896 (first) or 1024 to A and alternating blocks take 1024 out. Each step lists
   A, the phase command, PHASE_POS, LOCK_STATUS and the LOCK flag of one block, with d = (pos - CENTER) mod
   2^16 before the block. */

#define LOCK_WORD(window, center) (((window) & 63) | (((center) & 0xffff) << 16))

struct lock_step {
  int plain;
  int acc;
  int command;
  int phase_word;
  int lock_status;
  int lock_flag;
};

static void lock_setup(int port, int loop_word, int lock_word, int gain) {
  int offset;
  for (offset = 0; offset < 32; offset++) cec_model_pool_write(1024 + offset, 0);
  cec_model_pool_write(1024 + 6, UNIT_CURSOR);
  cec_model_configure(port, 1536, 16, 8, 0, 1024, 0, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, gain);
  cec_model_loop_config(port, loop_word);
  cec_model_lock_config(port, lock_word);
  cec_model_configure(port, 1536, 16, 8, 0, 1024, 2, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, gain);
}

static void lock_run(int port, int lock_word, const struct lock_step *steps, int count, const char *name) {
  const int zero[8] = {0};
  const int plain[8] = {16384, 16384, 16384, 16384, 16384, 16384, 16384, 16384};
  const int alternate[8] = {-16384, 16384, -16384, 16384, -16384, 16384, -16384, 16384};
  int dec[8], soft[8], user[8], status[5];
  char what[96];
  int k;

  lock_setup(port, LOOP_PLL_ON | (31 << 5) | (10 << 15), lock_word, 256);
  for (k = 0; k < count; k++) {
    cec_model_clear_flags(port, CEC_MODEL_FLAG_LOCK);
    cec_model_block(port, steps[k].plain ? plain : alternate, zero, dec, soft, user);
    cec_model_loop_status(port, status);
    snprintf(what, sizeof(what), "%s block %d: A", name, k);
    check_int(status[4], steps[k].acc, what);
    snprintf(what, sizeof(what), "%s block %d: phase command", name, k);
    check_int(cec_model_loop_command(port) & 3, steps[k].command, what);
    snprintf(what, sizeof(what), "%s block %d: PHASE_POS", name, k);
    check_int(status[2], steps[k].phase_word, what);
    snprintf(what, sizeof(what), "%s block %d: LOCK_STATUS", name, k);
    check_int(cec_model_mon_status(port, 0x24), steps[k].lock_status, what);
    snprintf(what, sizeof(what), "%s block %d: LOCK flag", name, k);
    check_int(cec_model_flags(port), steps[k].lock_flag ? CEC_MODEL_FLAG_LOCK : 0, what);
  }
}

static void test_lock_window(void) {
  const int zero[8] = {0};
  int dec[8], soft[8], user[8];

  /* CENTER 0, WINDOW 1: the later step to 1 is sent, the next three later ones are refused with A still
     taking 512 out, and the earlier step back to 0 is sent and clears EDGE. */
  const struct lock_step later_edge[7] = {
      {1, 896, 0, 0, 0, 0},          {1, 1408, 1, 0x10001, 0, 0},   {1, 1920, 0, 0x10001, 1, 1},
      {1, 2432, 0, 0x10001, 1, 1},   {0, 896, 0, 0x10001, 1, 1},    {0, -128, 0, 0x10001, 1, 0},
      {0, -640, 3, 0x20000, 0, 0}};

  /* CENTER -1, WINDOW 2: three earlier steps are sent (d = 1, 0, -1) and the fourth is refused (d = -2) */
  const struct lock_step earlier_edge[5] = {{0, -896, 0, 0, 0, 0},
                                            {0, -1408, 3, 0x1ffff, 0, 0},
                                            {0, -1920, 3, 0x2fffe, 0, 0},
                                            {0, -2432, 3, 0x3fffd, 0, 0},
                                            {0, -2944, 0, 0x3fffd, 1, 1}};

  /* CENTER 0x8000, WINDOW 63: d = -32768 at position 0, so the later step is sent, and at position 1
     d = -32767, so the earlier step is refused. A difference taken without the wrap would give +32768. */
  const struct lock_step wrap_low[5] = {{1, 896, 0, 0, 0, 0},
                                        {1, 1408, 1, 0x10001, 0, 0},
                                        {0, 384, 0, 0x10001, 0, 0},
                                        {0, -640, 0, 0x10001, 0, 0},
                                        {0, -1152, 0, 0x10001, 1, 1}};

  /* CENTER 0x8001, WINDOW 63: d = +32767 at position 0, so the later step is refused */
  const struct lock_step wrap_high[2] = {{1, 896, 0, 0, 0, 0}, {1, 1408, 0, 0, 1, 1}};

  /* WINDOW 0 sends every command whatever CENTER is */
  const struct lock_step no_window[2] = {{1, 896, 0, 0, 0, 0}, {1, 1408, 1, 0x10001, 0, 0}};

  cec_model_init();
  lock_run(16, LOCK_WORD(1, 0), later_edge, 7, "window later edge");
  lock_run(17, LOCK_WORD(2, -1), earlier_edge, 5, "window earlier edge");
  lock_run(18, LOCK_WORD(63, 0x8000), wrap_low, 5, "window CENTER 0x8000");
  lock_run(19, LOCK_WORD(63, 0x8001), wrap_high, 2, "window CENTER 0x8001");
  lock_run(20, LOCK_WORD(0, 100), no_window, 2, "no window");
  lock_run(21, 0xffc0 | LOCK_WORD(1, 0), later_edge, 7, "window with bits 15:6 set");

  /* A new run starts with EDGE clear, also when its block 0 is dropped. The status word keeps the old
     run's EDGE until the first block of the new run reaches the loops. */
  cec_model_configure(16, 1536, 16, 8, 0, 1024, 0, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  cec_model_configure(16, 1536, 16, 8, 0, 1024, 2, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  check_int(cec_model_lock_status(17), 1, "EDGE of the earlier edge case");
  cec_model_configure(17, 1536, 16, 8, 0, 1024, 0, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  cec_model_loop_config(17, 0);
  cec_model_configure(17, 1536, 16, 8, 0, 1024, 2, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  check_int(cec_model_lock_status(17), 1, "EDGE kept over the enable");
  cec_model_drop(17, zero, zero);
  check_int(cec_model_lock_status(17), 1, "EDGE kept over a dropped block 0");
  cec_model_block(17, zero, zero, dec, soft, user);
  check_int(cec_model_lock_status(17), 0, "afresh clears EDGE (block 1 after a dropped block 0)");
}

/* Integrator at the window edge. KP = 31 (no proportional term), KI = 0 (I adds m), THRESH = 10, CENTER 0
   and WINDOW 1, with the plain (m = 896 first, then 1024) and alternating (m = -1024) blocks of the window
   case. So I1 = I + m, A1 = A + I1, and every command or refusal takes 512 out of A. A refused later command
   keeps I1 only when it is negative, and a refused earlier one only when it is positive. */

struct integ_step {
  int plain;
  int integ;
  int acc;
  int command;
  int phase_word;
  int lock_flag;
};

static const struct integ_step integ_edge[9] = {
    {1, 896, 896, 0, 0, 0},           /* A1 = 896, no command */
    {1, 1920, 2304, 1, 0x10001, 0},   /* A1 = 2816, later sent at d = 0, I1 kept */
    {0, 0, 2688, 0, 0x10001, 1},      /* I1 = 896, A1 = 3200, later refused at d = 1, I' = min(896, 0) */
    {0, -1024, 1152, 0, 0x10001, 1},  /* A1 = 1664, later refused, I' = min(-1024, 0) */
    {0, -2048, -896, 0, 0x10001, 0},  /* A1 = -896, no command */
    {0, -3072, -3456, 3, 0x20000, 0}, /* A1 = -3968, earlier sent at d = 1 */
    {0, -4096, -7040, 3, 0x3ffff, 0}, /* A1 = -7552, earlier sent at d = 0, I1 kept */
    {1, 0, -9600, 0, 0x3ffff, 1},     /* I1 = -3072, A1 = -10112, earlier refused at d = -1, I' = max(-3072, 0) */
    {1, 1024, -8064, 0, 0x3ffff, 1}}; /* A1 = -8576, earlier refused, I' = max(1024, 0) */

#define INTEG_EDGE_LOOP (LOOP_PLL_ON | 31 | (10 << 15))

static void test_lock_integ(void) {
  const int zero[8] = {0};
  const int plain[8] = {16384, 16384, 16384, 16384, 16384, 16384, 16384, 16384};
  const int alternate[8] = {-16384, 16384, -16384, 16384, -16384, 16384, -16384, 16384};
  int dec[8], soft[8], user[8], status[5];
  struct cec_double_port *dbl = calloc(1, sizeof(*dbl));
  struct cec_double_config cfg;
  double dbl_soft[8];
  char what[96];
  int k;

  cec_model_init();
  lock_setup(22, INTEG_EDGE_LOOP, LOCK_WORD(1, 0), 256);
  for (k = 0; k < 9; k++) {
    const struct integ_step *step = &integ_edge[k];
    cec_model_clear_flags(22, CEC_MODEL_FLAG_LOCK);
    cec_model_block(22, step->plain ? plain : alternate, zero, dec, soft, user);
    cec_model_loop_status(22, status);
    snprintf(what, sizeof(what), "window integrator block %d: I", k);
    check_int(status[3], step->integ, what);
    snprintf(what, sizeof(what), "window integrator block %d: A", k);
    check_int(status[4], step->acc, what);
    snprintf(what, sizeof(what), "window integrator block %d: phase command", k);
    check_int(cec_model_loop_command(22) & 3, step->command, what);
    snprintf(what, sizeof(what), "window integrator block %d: PHASE_POS", k);
    check_int(status[2], step->phase_word, what);
    snprintf(what, sizeof(what), "window integrator block %d: LOCK flag", k);
    check_int(cec_model_flags(22), step->lock_flag ? CEC_MODEL_FLAG_LOCK : 0, what);
  }

  /* The double model gives the same I exactly. Its A also takes m 2^-31 a block, which KP = 31 rounds
     away in the bit-exact model. */
  memset(&cfg, 0, sizeof(cfg));
  cfg.nec = 16;
  cfg.nff = 8;
  cfg.mode = MODE_DATA;
  cfg.freeze = FREEZE_EC | FREEZE_FF | FREEZE_FB;
  cfg.gain = 256;
  cfg.loop = INTEG_EDGE_LOOP;
  cfg.lock = LOCK_WORD(1, 0);
  cec_double_reset(dbl);
  dbl->ff[0] = 1.0;
  cec_double_configure(dbl, &cfg);
  for (k = 0; k < 9; k++) {
    const struct integ_step *step = &integ_edge[k];
    cec_double_block(dbl, step->plain ? plain : alternate, zero, dec, dbl_soft);
    snprintf(what, sizeof(what), "double model window integrator block %d: I", k);
    check(dbl->integ == step->integ, what);
    snprintf(what, sizeof(what), "double model window integrator block %d: A", k);
    check(fabs(dbl->acc - step->acc) < 0.01, what);
    snprintf(what, sizeof(what), "double model window integrator block %d: phase command", k);
    check_int(dbl->command & 3, step->command, what);
    snprintf(what, sizeof(what), "double model window integrator block %d: PHASE_POS", k);
    check_int(dbl->phase_pos & 0xffff, step->phase_word & 0xffff, what);
    snprintf(what, sizeof(what), "double model window integrator block %d: refused", k);
    check_int(dbl->refused, step->lock_flag, what);
  }
  free(dbl);
}

/* CLAMP of the AGC, AGC_STEP = 0, PAM-4 (reference 512 per symbol). Zero samples give soft 0 and
   a = 4096. A sample of 16384 gives z = 2^19, and at g = 2048 y = 4 levels (soft 1024) and a = -4096. At
   g = 1 it gives soft 1 and a = 4088. A sample of 128 at g = 2^18 - 1 gives z = 4096, y = 2^18 - 1 (soft
   1024, q 3) and a = -4096. */

#define LOOP_AGC_ON (1 << 29)

static void clamp_block(int port, int sample, int want_gain, int want_clamp, int want_sat, const char *name) {
  const int zero[8] = {0};
  int rx[8], dec[8], soft[8], user[8], status[5], s;
  char what[96];
  for (s = 0; s < 8; s++) rx[s] = sample;
  cec_model_clear_flags(port, CEC_MODEL_FLAG_SAT);
  cec_model_block(port, rx, zero, dec, soft, user);
  cec_model_loop_status(port, status);
  snprintf(what, sizeof(what), "%s: LIVE_GAIN", name);
  check_int(status[0], want_gain, what);
  snprintf(what, sizeof(what), "%s: LOCK_STATUS", name);
  check_int(cec_model_lock_status(port), want_clamp ? 2 : 0, what);
  snprintf(what, sizeof(what), "%s: SAT flag", name);
  check_int(cec_model_flags(port), want_sat ? CEC_MODEL_FLAG_SAT : 0, what);
}

static void test_agc_clamp(void) {
  cec_model_init();

  /* Low end: 2048 - 4096 clamps to 1, and 1 + 4088 is in range again */
  lock_setup(22, LOOP_AGC_ON, 0, 2048);
  clamp_block(22, 16384, 1, 1, 1, "AGC below 1");
  clamp_block(22, 16384, 4089, 0, 0, "AGC back in range from 1");

  /* High end: 262043 + 4096 clamps to 2^18 - 1 twice, 262143 - 4096 clears CLAMP, 258047 + 4096 lands
     on 2^18 - 1 exactly without a clamp, and the next block clamps again */
  lock_setup(23, LOOP_AGC_ON, 0, 262043);
  clamp_block(23, 0, 262143, 1, 1, "AGC above 2^18 - 1");
  clamp_block(23, 0, 262143, 1, 1, "AGC above 2^18 - 1 again");
  clamp_block(23, 128, 258047, 0, 0, "AGC back in range from 2^18 - 1");
  clamp_block(23, 0, 262143, 0, 0, "AGC on 2^18 - 1 exactly");
  clamp_block(23, 0, 262143, 1, 1, "AGC above 2^18 - 1 a third time");

  /* A data-mode block without AGC_ON keeps CLAMP, and the first block of a new run clears it */
  cec_model_loop_config(23, 0);
  cec_model_configure(23, 1536, 16, 8, 0, 1024, 2, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 262043);
  clamp_block(23, 0, 262043, 1, 0, "AGC off keeps CLAMP");
  cec_model_configure(23, 1536, 16, 8, 0, 1024, 0, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 300);
  cec_model_configure(23, 1536, 16, 8, 0, 1024, 2, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 300);
  check_int(cec_model_lock_status(23), 2, "CLAMP kept over the enable");
  clamp_block(23, 0, 300, 0, 0, "afresh clears CLAMP");
}

/* Held equalizer taps. REF = 1 with HOLD keeps f1 in data mode, and with PLL_ON f0 as well, while f2 and
   the taps after it adapt. Nothing is held in training or without HOLD. */

static void hold_case(int mode, int hold, int pll, int want[3], const char *what) {
  const int zero[8] = {0};
  int rx[8] = {3000, -2000, 1000, 4000, -3000, 2000, -1000, 500};
  int dec[8], soft[8], user[8];
  int offset, k, held[3];

  cec_model_init();
  for (offset = 0; offset < 32; offset++) cec_model_pool_write(1024 + offset, 0);
  cec_model_pool_write(1024 + 6, 0x100000);
  cec_model_pool_write(1024 + 7, UNIT_CURSOR);
  cec_model_pool_write(1024 + 14, 0x100000);
  cec_model_loop_config(13, pll ? LOOP_PLL_ON | (31 << 5) | (31 << 15) : 0);
  cec_model_ref_config(13, 1, hold);
  cec_model_configure(13, 1536, 16, 8, 0, 1024, mode, 0, 0, 1, 2, 7, 4, 4, 10, 14, 1024, 0, 256);
  for (k = 0; k < 3; k++) cec_model_block(13, rx, zero, dec, soft, user);
  held[0] = cec_model_pool_read(1024 + 6) == 0x100000;
  held[1] = cec_model_pool_read(1024 + 7) == UNIT_CURSOR;
  held[2] = cec_model_pool_read(1024 + 14) == 0x100000;
  check_array(held, want, 3, what);
}

static void test_held_taps(void) {
  int none[3] = {0, 0, 0};
  int ref_only[3] = {0, 1, 0};
  int ref_and_before[3] = {1, 1, 0};
  hold_case(2, 0, 1, none, "no tap held without HOLD");
  hold_case(1, 1, 1, none, "no tap held in echo training");
  hold_case(2, 1, 0, ref_only, "HOLD keeps the reference tap");
  hold_case(2, 1, 1, ref_and_before, "HOLD and PLL_ON keep the taps up to the reference");
}

/* CLIP hold. A sequence of blocks on the two-tap port: 'c' a block with a full-scale sample, '.' a clean block,
   'D' and 'd' the same blocks dropped, 'r' a new configuration and 'e' an enable after the port is turned off.
   Each block gives '1' when it sets the CLIP flag and '0' when not, and a processed block must carry the same
   in TUSER bit 4 of every beat. */

static void clip_sequence(int port, const char *events, const char *want, const char *what) {
  const int zero[8] = {0};
  int clipped_rx[8];
  int dec[8], soft[8], user[8];
  char got[64], label[160];
  int count = 0, beats_agree = 1;
  const char *e;
  int s;

  memcpy(clipped_rx, two_tap_rx0, sizeof(clipped_rx));
  clipped_rx[2] = -32768;
  cec_model_init();
  two_tap_setup(port, 0, 4, 4, 0, 0);
  for (e = events; *e; e++) {
    int clip;
    if (*e == 'r' || *e == 'e') {
      if (*e == 'e') cec_model_configure(port, PERIOD, 16, 8, 0, 0, 0, 0, 0, 0, 4, 4, 14, 18, 10, 14, 0, 0, 256);
      two_tap_setup(port, 0, 4, 4, 0, 0);
      continue;
    }
    cec_model_clear_flags(port, CEC_MODEL_FLAG_CLIP);
    if (*e == 'D' || *e == 'd') {
      cec_model_drop(port, *e == 'D' ? clipped_rx : zero, two_tap_tx1);
    } else {
      cec_model_block(port, *e == 'c' ? clipped_rx : zero, *e == 'c' ? two_tap_tx0 : two_tap_tx1, dec, soft, user);
    }
    clip = (cec_model_flags(port) & CEC_MODEL_FLAG_CLIP) != 0;
    if (*e == 'c' || *e == '.')
      for (s = 0; s < 8; s++) beats_agree &= ((user[s] >> 4) & 1) == clip;
    got[count++] = clip ? '1' : '0';
  }
  got[count] = 0;
  snprintf(label, sizeof(label), "%s (%s gives %s, want %s)", what, events, got, want);
  check(!strcmp(got, want), label);
  snprintf(label, sizeof(label), "%s: TUSER bit 4 follows the CLIP flag", what);
  check(beats_agree, label);
}

/* Block 7 of the first sequence has zero samples, tx1 and the unchanged words h0 = 2^20 and h1 = -2^19, so
   eg = -4096 x(n) + 2048 x(n-1) = {10240, -10240, -2048, 6144, -14336, 18432, -10240, 6144} with x(-1) = -1
   from block 6. Slot 8 applies G0 = sum eg x(n) = -163840 and G1 = sum eg x(n-1) = 131072 at step 4 + 1,
   which gives h0 = 2^20 - 5120 and h1 = -2^19 + 4096. Any earlier gradient would have moved both words. */

static void test_clip_hold(void) {
  clip_sequence(4, "c........", "111111100", "a clipped block holds the next six");
  check_int(cec_model_pool_read(0), 1048576 - 5120, "h0 after the first slot past the hold");
  check_int(cec_model_pool_read(1), word24(-524288 + 4096), "h1 after the first slot past the hold");

  clip_sequence(4, "c..c.......", "11111111110", "a second clip three blocks on restarts the hold");
  clip_sequence(4, "c.d.....", "11111110", "a dropped block counts inside the hold");
  clip_sequence(4, ".D.......", "011111110", "a dropped block with a clipped sample starts a hold");
  clip_sequence(4, "c.e..", "1100", "an enable restarts the hold at zero");
  clip_sequence(4, "c.r......", "11111110", "a new configuration keeps the hold");
}

/* Loops in the hold. Data mode, unit cursor, GAIN 256, AGC_ON with AGC_STEP 10, AFE_GAIN_ON with RAW_LOW 8
   and RAW_HIGH 15. Block 0 has a full-scale sample (peak 15) and steps the AFE gain down. Blocks 1 to 7 are
   +-100 (peak 0), compensated to +-119 from block 3 on, so soft = +-1, a = 8 (512 - 1) = 4088 and the AGC
   adds rnd(4088, 10) = 4. Blocks 1 and 2 are held off. The hold keeps g at 256 and sends no step up until
   block 7, which steps up and leaves g = 260. MSE_AVG 0 gives the power of block 7 alone,
   8 x 65298^2 >> 9 = 66622325 with e = +-(2^16 - 238). */

static void test_clip_hold_loops(void) {
  const int zero[8] = {0};
  int quiet[8] = {100, -100, 100, -100, 100, -100, 100, -100};
  int full[8] = {32767, -100, 100, -100, 100, -100, 100, -100};
  const int want_cmd[8] = {12, 0, 0, 0, 0, 0, 0, 4};
  const int want_gain[8] = {256, 256, 256, 256, 256, 256, 256, 260};
  const int want_mse[8] = {0, 0, 0, 0, 0, 0, 0, 66622325};
  int got_cmd[8], got_gain[8], got_mse[8];
  int dec[8], soft[8], user[8], status[5], k;

  cec_model_init();
  cec_model_mon_configure(24, mon_config(0, 0, 0, 0, 0));
  loop_drop_setup(24, LOOP_AGC_ON | LOOP_AFE_GAIN_ON | (10 << 10) | (8 << 20) | (15 << 24));
  for (k = 0; k < 8; k++) {
    cec_model_block(24, k == 0 ? full : quiet, zero, dec, soft, user);
    cec_model_loop_status(24, status);
    got_cmd[k] = cec_model_loop_command(24);
    got_gain[k] = status[0];
    got_mse[k] = cec_model_mon_status(24, 0x14);
  }
  check_array(got_cmd, want_cmd, 8, "hold: AFE gain down on the clip, no step up in the hold");
  check_array(got_gain, want_gain, 8, "hold: no AGC update in the hold");
  check_array(got_mse, want_mse, 8, "hold: no MSE average in the hold");
}

/* The double model holds the same six blocks, drops included, and --clip-hold=0 of the runner gives the
   old rule */

static void double_hold_case(int hold, const char *events, const char *want, const char *what) {
  const int zero[8] = {0};
  int full[8] = {32767, 0, 0, 0, 0, 0, 0, 0};
  struct cec_double_port *dbl = calloc(1, sizeof(*dbl));
  struct cec_double_config cfg;
  int dec[8];
  double soft[8];
  char got[64], label[160];
  int count = 0;
  const char *e;

  memset(&cfg, 0, sizeof(cfg));
  cfg.nec = 16;
  cfg.nff = 8;
  cfg.mode = MODE_TRAIN;
  cfg.freeze = FREEZE_FF | FREEZE_FB;
  cfg.ec_start = cfg.ec_final = 4;
  cfg.gain = 256;
  cec_double_reset(dbl);
  if (hold >= 0) dbl->clip_hold = hold;
  dbl->ff[0] = 1.0;
  cec_double_configure(dbl, &cfg);
  for (e = events; *e; e++) {
    if (*e == 'D' || *e == 'd')
      cec_double_drop(dbl, *e == 'D' ? full : zero, zero);
    else
      cec_double_block(dbl, *e == 'c' ? full : zero, zero, dec, soft);
    got[count++] = dbl->mark_clipped ? '1' : '0';
  }
  got[count] = 0;
  snprintf(label, sizeof(label), "double model: %s (%s gives %s, want %s)", what, events, got, want);
  check(!strcmp(got, want), label);
  free(dbl);
}

static void test_double_hold(void) {
  double_hold_case(-1, "c.......", "11111110", "six held blocks by default");
  double_hold_case(-1, "c.d.....", "11111110", "a dropped block counts inside the hold");
  double_hold_case(-1, ".D.......", "011111110", "a dropped block with a clipped sample starts a hold");
  double_hold_case(0, "c..", "100", "no hold at length 0");
}

/* Bit-exact against double on small random cases */

/* RX_LEVEL. Block k of the first run peaks at raw 2048 (k mod 8), so P = k mod 8 and a group of 16 has PEAK 7
   and MEAN 2 x 28 = 56. A dropped block is not counted, and the first block of a new run starts afresh. */

static void level_block(int port, int raw, int drop) {
  const int zero[8] = {0};
  int rx[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int dec[8], soft[8], user[8];
  rx[3] = -raw;
  if (drop) cec_model_drop(port, rx, zero);
  else cec_model_block(port, rx, zero, dec, soft, user);
}

static int level_word(int peak, int mean, int count, int valid) {
  return peak | (mean << 8) | (count << 16) | (valid << 24);
}

static void test_rx_level(void) {
  int k;
  cec_model_init();
  check_int(cec_model_rx_level(13), 0, "RX_LEVEL after reset");
  loop_drop_setup(13, 0);
  check_int(cec_model_rx_level(13), 0, "RX_LEVEL after the enable");
  for (k = 0; k < 15; k++) level_block(13, 2048 * (k % 8), 0);
  check_int(cec_model_rx_level(13), level_word(0, 0, 15, 0), "RX_LEVEL after 15 blocks");
  level_block(13, 32767, 1);
  check_int(cec_model_rx_level(13), level_word(0, 0, 15, 0), "RX_LEVEL keeps a dropped block out");
  level_block(13, 2048 * 7 + 2047, 0);
  check_int(cec_model_rx_level(13), level_word(7, 56, 0, 1), "RX_LEVEL after the first group");
  level_block(13, 32768, 0);
  check_int(cec_model_rx_level(13), level_word(7, 56, 1, 1), "RX_LEVEL counts a full-scale block");
  for (k = 0; k < 15; k++) level_block(13, 32768, 0);
  check_int(cec_model_rx_level(13), level_word(15, 240, 0, 1), "RX_LEVEL of a clipped group");

  /* Stop and enable: the old values stay until the first block that reaches the loops, even after a drop */
  cec_model_configure(13, 1536, 16, 8, 0, 1024, 0, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  cec_model_configure(13, 1536, 16, 8, 0, 1024, 1, 0, 1, 7, 2, 7, 14, 18, 10, 14, 1024, 0, 256);
  level_block(13, 4096, 1);
  check_int(cec_model_rx_level(13), level_word(15, 240, 0, 1), "RX_LEVEL kept over the enable and a drop");
  level_block(13, 6144, 0);
  check_int(cec_model_rx_level(13), level_word(0, 0, 1, 0), "RX_LEVEL afresh after the enable");
}

/* AFE_STATE. Commands of blocks 20 (gain down, phase later) and 21 (phase earlier) pend until symbols 183 and
   191. A stop keeps N and the pending commands, a later request still adds one, and an enable clears all. */

static void test_afe_state(void) {
  long long symbol;
  cec_model_init();
  check_int(cec_model_afe_status(14), 0, "AFE_STATE after reset");
  cec_model_afe_enable(14);
  for (symbol = 0; symbol < 176; symbol++) cec_model_afe_symbol(14, symbol);
  cec_model_afe_request(14, 19, 0);
  cec_model_afe_request(14, 20, 13);
  check_int(cec_model_afe_status(14), 0x4d0010, "AFE_STATE with block 20 pending");
  for (; symbol < 183; symbol++) cec_model_afe_symbol(14, symbol);
  cec_model_afe_request(14, 21, 3);
  check_int(cec_model_afe_status(14), 0x534d0030, "AFE_STATE with blocks 20 and 21 pending");
  cec_model_afe_symbol(14, symbol++);
  check_int(cec_model_afe_status(14), 0x5300002f, "AFE_STATE after symbol 183");
  for (; symbol < 192; symbol++) cec_model_afe_symbol(14, symbol);
  check_int(cec_model_afe_status(14), 0xf, "AFE_STATE after symbol 191");

  cec_model_afe_request(14, 22, 12);
  cec_model_afe_stop(14);
  cec_model_afe_request(14, 23, 1);
  for (; symbol < 208; symbol++) cec_model_afe_symbol(14, symbol);
  check_int(cec_model_afe_status(14), 0x716c003f, "AFE_STATE frozen by the stop");
  cec_model_afe_enable(14);
  check_int(cec_model_afe_status(14), 0, "AFE_STATE after the enable");
  for (symbol = 0; symbol < 23; symbol++) cec_model_afe_symbol(14, symbol);
  check_int(cec_model_afe_status(14), 0, "AFE_STATE ignores a command of the last run");
}

static unsigned long long rng_state;

static unsigned long long rng_next(void) {
  unsigned long long z = (rng_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static int rng_below(int n) { return (int)(rng_next() % (unsigned long long)n); }

static double rng_signed(void) { return (rng_next() >> 11) * (2.0 / 9007199254740992.0) - 1.0; }

static int random_level(int pam_code) {
  int levels = 4 << pam_code;
  return 2 * rng_below(levels) - (levels - 1);
}

struct random_case {
  int nec;
  int nff;
  int nfb;
  int mode;
  int pam_code;
  int decim_code;
  int freeze;
  int ec_step;
  int ff_step;
  int fb_step;
  int leak;
  int gain;
};

static void random_compare(int index, const struct random_case *rc) {
  enum { BLOCKS = 400, HISTORY = 64 };
  struct cec_double_port *dbl = calloc(1, sizeof(*dbl));
  struct cec_double_config cfg;
  double echo_path[HISTORY], far_path[3] = {1.0, 0.3, -0.1};
  int tx_line[BLOCKS * 8], far[BLOCKS * 8];
  double diff_power = 0.0, ref_power = 0.0;
  int mismatches = 0, decisions = 0, level_differ = 0;
  int base = 16 * rng_below(100);
  int offset, tap, k, s, i;
  char label[160];

  double echo_scale = rc->mode == MODE_DATA ? 0.002 : 0.02;

  for (i = 0; i < HISTORY; i++) echo_path[i] = i < rc->nec ? echo_scale * rng_signed() * exp(-i / 8.0) : 0.0;
  for (i = 0; i < BLOCKS * 8; i++) {
    tx_line[i] = random_level(rc->pam_code);
    far[i] = random_level(rc->pam_code);
  }

  /* both models start from a unit cursor */
  cec_model_init();
  for (offset = 0; offset < 8 * cec_model_rows(rc->nec, rc->nff, rc->nfb); offset++)
    if (cec_model_word_tap(rc->nec, rc->nff, rc->nfb, offset, &tap) == CEC_MODEL_KIND_FF && tap == 0)
      cec_model_pool_write(base + offset, UNIT_CURSOR);
  cec_model_configure(11, PERIOD, rc->nec, rc->nff, rc->nfb, base, rc->mode, rc->pam_code, rc->decim_code, rc->freeze,
                      rc->ec_step, rc->ec_step + 3, rc->ff_step, rc->ff_step + 3, rc->fb_step, rc->fb_step + 3, 100,
                      rc->leak, rc->gain);

  memset(&cfg, 0, sizeof(cfg));
  cfg.nec = rc->nec;
  cfg.nff = rc->nff;
  cfg.nfb = rc->nfb;
  cfg.mode = rc->mode;
  cfg.pam_code = rc->pam_code;
  cfg.decim_code = rc->decim_code;
  cfg.freeze = rc->freeze;
  cfg.ec_start = rc->ec_step;
  cfg.ec_final = rc->ec_step + 3;
  cfg.ff_start = rc->ff_step;
  cfg.ff_final = rc->ff_step + 3;
  cfg.fb_start = rc->fb_step;
  cfg.fb_final = rc->fb_step + 3;
  cfg.gear_interval = 100;
  cfg.leak = rc->leak;
  cfg.gain = rc->gain;
  cec_double_reset(dbl);
  dbl->ff[0] = 1.0;
  cec_double_configure(dbl, &cfg);

  for (k = 0; k < BLOCKS; k++) {
    int rx[8], dec[8], soft[8], user[8], z[8], est[8], ddec[8];
    double dsoft[8];

    /* echo plus, in data mode, far-end symbols at 1/16 full scale per level with some ISI */
    for (s = 0; s < 8; s++) {
      int n = 8 * k + s;
      double v = 0.0;
      for (i = 0; i < HISTORY && i <= n; i++) v += echo_path[i] * tx_line[n - i];
      if (rc->mode == MODE_DATA)
        for (i = 0; i < 3 && i <= n; i++) v += far_path[i] * far[n - i] / 16.0;
      rx[s] = (int)floor(v * 32768.0 + 0.5);
    }
    cec_model_block(11, rx, &tx_line[8 * k], dec, soft, user);
    cec_model_last_z(11, z, est);
    cec_double_block(dbl, rx, &tx_line[8 * k], ddec, dsoft);
    level_differ += cec_model_rx_level(11) != cec_double_rx_level(dbl);
    if (k >= BLOCKS / 2) {
      for (s = 0; s < 8; s++) {
        double zf = z[s] / 1048576.0;
        diff_power += (zf - dbl->last_z[s]) * (zf - dbl->last_z[s]);
        ref_power += (rx[s] / 32768.0) * (rx[s] / 32768.0);
        if (rc->mode == MODE_DATA) {
          mismatches += dec[s] != ddec[s];
          decisions++;
        }
      }
    }
  }

  /* Over the second half the z difference must stay 30 dB below the receive power. */
  snprintf(label, sizeof(label), "random case %d (Nec %d, Nff %d, Nfb %d, mode %d, PAM-%d): z difference %.1f dB", index,
           rc->nec, rc->nff, rc->nfb, rc->mode, 4 << rc->pam_code, 10.0 * log10(diff_power / ref_power));
  printf("%s\n", label);
  check(diff_power <= 0.001 * ref_power, label);
  snprintf(label, sizeof(label), "random case %d: RX_LEVEL of both models, last %08x", index,
           cec_model_rx_level(11));
  check(level_differ == 0 && (cec_model_rx_level(11) >> 24) == 1, label);
  if (rc->mode == MODE_DATA) {
    snprintf(label, sizeof(label), "random case %d: decisions agree (%d of %d differ)", index, mismatches, decisions);
    printf("%s\n", label);
    check(mismatches <= decisions / 100, label);
  }
  free(dbl);
}

static void test_random_consistency(void) {
  const struct random_case cases[] = {
      {16, 8, 0, MODE_TRAIN, 0, 1, FREEZE_FF | FREEZE_FB, 3, 14, 10, 0, 256},
      {40, 8, 2, MODE_TRAIN, 2, 0, FREEZE_FF, 1, 14, 10, 0, 256},
      {64, 16, 4, MODE_TRAIN, 1, 2, FREEZE_FF, 2, 14, 10, 12, 256},
      {24, 12, 0, MODE_TRAIN, 0, 1, FREEZE_FB, 3, 8, 10, 0, 256},
      {32, 8, 3, MODE_DATA, 0, 1, FREEZE_FF, 8, 14, 6, 0, 4096},
      {48, 16, 2, MODE_DATA, 1, 0, 0, 7, 14, 7, 0, 4096},
  };
  int i;

  rng_state = 12345;
  for (i = 0; i < (int)(sizeof(cases) / sizeof(cases[0])); i++) random_compare(i, &cases[i]);
}

int main(void) {
  test_rnd_sat();
  test_slicer();
  test_rows();
  test_lms_word();
  test_two_tap();
  test_no_gradient();
  test_feedback();
  test_saturation();
  test_gear();
  test_monitors();
  test_loop_drops();
  test_loop_hysteresis();
  test_lock_window();
  test_lock_integ();
  test_agc_clamp();
  test_held_taps();
  test_clip_hold();
  test_clip_hold_loops();
  test_double_hold();
  test_rx_level();
  test_afe_state();
  test_random_consistency();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
