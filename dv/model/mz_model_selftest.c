/* Musanze-EC model self-test */
#include "mz_model.h"
#include "mz_model_int.h"

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define ST_IDLE 0
#define ST_SILENCE 1
#define ST_ECHO_TRAIN 2
#define ST_FAR_TRAIN 3
#define ST_DUPLEX_TRAIN 4
#define ST_DFE_EXPORT 5
#define ST_SWITCHOVER 6
#define ST_DATA 7

#define MASTER 0
#define SLAVE 1

#define FRAME_LEN 1080
#define MARKER_LEN 128
#define TRAIN_PERIOD 32767

typedef struct {
  int x;
  int dac[4];
  int tx_data;
} symbol_out;

static int passed;
static int failed;

static void check(const char *name, long long got, long long want) {
  if (got == want) {
    passed++;
  } else {
    failed++;
    printf("  FAIL %s: got %lld, expected %lld\n", name, got, want);
  }
}

static void group(const char *name) { printf("checking %s\n", name); }

static symbol_out send(int pair, int state, int bits, int ack, int valid,
                       int beat, int bank) {
  symbol_out out;

  mz_model_tx_symbol(pair, state, bits, ack, valid, beat, bank, &out.x,
                     &out.dac[0], &out.dac[1], &out.dac[2], &out.dac[3],
                     &out.tx_data);
  return out;
}

/* Table-driven CRC-16 0x1021, one byte at a time */
static uint16_t crc_table[256];

static void crc_table_build(void) {
  int byte;
  int bit;

  for (byte = 0; byte < 256; byte++) {
    uint16_t crc = (uint16_t)(byte << 8);
    for (bit = 0; bit < 8; bit++) {
      crc = (crc & 0x8000u) ? (uint16_t)((crc << 1) ^ 0x1021u)
                            : (uint16_t)(crc << 1);
    }
    crc_table[byte] = crc;
  }
}

static uint16_t crc_table_bytes(const uint8_t *data, int len) {
  uint16_t crc = 0xFFFFu;
  int i;

  for (i = 0; i < len; i++) {
    crc = (uint16_t)((crc << 8) ^ crc_table[((crc >> 8) ^ data[i]) & 0xFFu]);
  }
  return crc;
}

static unsigned crc_model_bytes(const uint8_t *data, int len) {
  unsigned crc = 0xFFFFu;
  int i;
  int bit;

  for (i = 0; i < len; i++) {
    for (bit = 7; bit >= 0; bit--) {
      crc = mz_model_crc16_bit(crc, (data[i] >> bit) & 1u);
    }
  }
  return crc;
}

/* Recover e(n) from 2-PAM symbols the way the far end does */
typedef struct {
  int role;
  unsigned history[16];
} descrambler;

static void descrambler_reset(descrambler *d, int role) {
  int i;

  d->role = role;
  for (i = 0; i < 16; i++) d->history[i] = 1;
}

static int descramble(descrambler *d, int x) {
  unsigned s = x > 0;
  int tap = d->role == SLAVE ? 11 : 14;
  int e = (int)(s ^ d->history[tap] ^ d->history[15]);
  int i;

  for (i = 15; i > 1; i--) d->history[i] = d->history[i - 1];
  d->history[1] = s;
  return e;
}

static unsigned lcg_state = 12345u;

static unsigned lcg_next(void) {
  lcg_state = lcg_state * 1103515245u + 12345u;
  return (lcg_state >> 16) & 0x7FFFu;
}

static void test_helpers(void) {
  group("shift, wrap, sign extension and saturation helpers");
  check("asr64(-1, 13)", mz_model_asr64(-1, 13), -1);
  check("asr64(-8192, 13)", mz_model_asr64(-8192, 13), -1);
  check("asr64(-8193, 13)", mz_model_asr64(-8193, 13), -2);
  check("asr64(8191, 13)", mz_model_asr64(8191, 13), 0);
  check("asr64(-(2^40), 10)", mz_model_asr64(-((int64_t)1 << 40), 10),
        -((int64_t)1 << 30));
  check("wrap12(2047)", mz_model_wrap12(2047), 2047);
  check("wrap12(2048)", mz_model_wrap12(2048), -2048);
  check("wrap12(-2049)", mz_model_wrap12(-2049), 2047);
  check("wrap12(4095)", mz_model_wrap12(4095), -1);
  check("wrap12(-4096 - 5)", mz_model_wrap12(-4101), -5);
  check("sext16(0x8000)", mz_model_sext16(0x8000), -32768);
  check("sext16(0x17FFF)", mz_model_sext16(0x17FFF), 32767);
  check("sext16(-1)", mz_model_sext16(-1), -1);
  check("sat16(40000)", mz_model_sat16(40000), 32767);
  check("sat16(-40000)", mz_model_sat16(-40000), -32768);
  check("sat16(-32768)", mz_model_sat16(-32768), -32768);
}

static void test_crc(void) {
  static const uint8_t check_string[] = "123456789";
  uint8_t data[129];
  int i;

  group("CRC-16 against a table-driven CRC");
  crc_table_build();
  check("table CRC of 123456789", crc_table_bytes(check_string, 9), 0x29B1);
  check("model CRC of 123456789", crc_model_bytes(check_string, 9), 0x29B1);
  check("model CRC of no bits", crc_model_bytes(check_string, 0), 0xFFFF);
  check("model CRC of 0x00", crc_model_bytes((const uint8_t *)"\0", 1),
        crc_table_bytes((const uint8_t *)"\0", 1));
  for (i = 0; i < 129; i++) data[i] = (uint8_t)lcg_next();
  check("model CRC of a random export payload", crc_model_bytes(data, 129),
        crc_table_bytes(data, 129));
}

static void test_mapper(void) {
  static const int edge[4] = {1920, 1984, 2016, 2032};
  static const int step[4] = {128, 64, 32, 16};
  int bits;

  group("mapper levels at the edges of 16-, 32-, 64- and 128-PAM");
  for (bits = 3; bits <= 6; bits++) {
    unsigned top = (1u << (bits + 1)) - 1u;
    unsigned mid = 1u << bits;
    unsigned i;
    int spacing_ok = 1;
    char name[64];

    sprintf(name, "level(0) at %d bits", bits);
    check(name, mz_model_map_level(0, bits), -edge[bits - 3]);
    sprintf(name, "level(M-1) at %d bits", bits);
    check(name, mz_model_map_level(top, bits), edge[bits - 3]);
    sprintf(name, "level(M/2) at %d bits", bits);
    check(name, mz_model_map_level(mid, bits), step[bits - 3]);
    sprintf(name, "level(M/2-1) at %d bits", bits);
    check(name, mz_model_map_level(mid - 1, bits), -step[bits - 3]);

    /* Subset members sit four levels apart */
    for (i = 0; i + 4 <= top; i++) {
      if (mz_model_map_level(i + 4, bits) - mz_model_map_level(i, bits) !=
          8 * step[bits - 3])
        spacing_ok = 0;
    }
    sprintf(name, "subset spacing at %d bits", bits);
    check(name, spacing_ok, 1);
  }
}

static void test_trellis(void) {
  static const unsigned input[8] = {1, 0, 1, 1, 0, 0, 1, 0};
  static const unsigned z0[8] = {0, 0, 1, 1, 0, 1, 0, 1};
  static const unsigned after[8] = {0x2, 0x1, 0xB, 0xE, 0x7, 0xA, 0x7, 0xA};
  unsigned state = 0;
  unsigned z0_hist[1000];
  unsigned u_hist[1000];
  int parity_ok = 1;
  int t;

  group("trellis encoder on a worked sequence");
  for (t = 0; t < 8; t++) {
    unsigned z = mz_model_trellis_step(&state, input[t]);
    char name[48];
    sprintf(name, "z1 at step %d", t);
    check(name, z >> 1, input[t]);
    sprintf(name, "z0 at step %d", t);
    check(name, z & 1u, z0[t]);
    sprintf(name, "state after step %d", t);
    check(name, state, after[t]);
  }

  /* Check z0(t) ^ z0(t-1) ^ z0(t-4) ^ z1(t-2) = 0, from h0 = 23 and h1 = 04 */
  state = 0;
  for (t = 0; t < 1000; t++) {
    u_hist[t] = lcg_next() & 1u;
    z0_hist[t] = mz_model_trellis_step(&state, u_hist[t]) & 1u;
  }
  for (t = 4; t < 1000; t++) {
    if (z0_hist[t] ^ z0_hist[t - 1] ^ z0_hist[t - 4] ^ u_hist[t - 2])
      parity_ok = 0;
  }
  check("parity check h0 = 23, h1 = 04 over 1000 steps", parity_ok, 1);
}

static void test_scrambler(void) {
  static const char master_c[] = "0000000000000000001111100";
  static const char slave_c[] = "0000011111000001111100011";
  uint32_t scrambler;
  int k;
  char name[48];

  group("DATA scrambler from all ones on zero input");
  scrambler = 0x7FFFFFu;
  for (k = 0; k < 25; k++) {
    sprintf(name, "master c(%d)", k);
    check(name, mz_model_scramble_bit(&scrambler, 0, MASTER),
          master_c[k] - '0');
  }
  scrambler = 0x7FFFFFu;
  for (k = 0; k < 25; k++) {
    sprintf(name, "slave c(%d)", k);
    check(name, mz_model_scramble_bit(&scrambler, 0, SLAVE), slave_c[k] - '0');
  }
}

static void test_training(void) {
  static const char master_s[] = "00000000000000100000";
  static const char slave_s[] = "00000000000111100000";
  static const int divisors[3] = {7, 31, 151};
  static int seq[2 * TRAIN_PERIOD];
  int role;
  int n;
  char name[64];

  for (role = MASTER; role <= SLAVE; role++) {
    const char *expect = role == MASTER ? master_s : slave_s;
    int periodic = 1;
    int d;

    group(role == MASTER ? "master training sequence"
                         : "slave training sequence");
    mz_model_init(4);
    mz_model_set_role(0, role);
    for (n = 0; n < 20; n++) {
      symbol_out out = send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
      sprintf(name, "training symbol %d", n);
      check(name, out.x, expect[n] == '1' ? 0x400 : -0x400);
      check("training symbol is not DATA", out.tx_data, 0);
    }

    /* Hold the generator in the zero states */
    send(0, ST_IDLE, 6, 0, 0, 0, 0);
    send(0, ST_FAR_TRAIN, 6, 0, 0, 0, 0);
    for (n = 0; n < 2 * TRAIN_PERIOD; n++) {
      seq[n] = send(0, n & 1 ? ST_DUPLEX_TRAIN : ST_ECHO_TRAIN, 6, 0, 0, 0, 0)
                   .x;
    }
    sprintf(name, "symbol 20 after the zero states");
    check(name, seq[0] > 0, 0);
    for (n = 0; n < TRAIN_PERIOD; n++) {
      if (seq[n] != seq[n + TRAIN_PERIOD]) periodic = 0;
    }
    check("period divides 32767", periodic, 1);
    for (d = 0; d < 3; d++) {
      int sub = TRAIN_PERIOD / divisors[d];
      int repeats = 1;
      for (n = 0; n < TRAIN_PERIOD; n++) {
        if (seq[n] != seq[n + sub]) repeats = 0;
      }
      sprintf(name, "no period of 32767/%d", divisors[d]);
      check(name, repeats, 0);
    }
  }
}

static void test_data_chain(void) {
  static const int beats[5] = {0x01, 0x3E, 0x01, 0x00, 0x2A};
  static const int valid[5] = {1, 1, 1, 1, 0};
  static const int level[5] = {-1968, 1936, -1936, 1968, 1936};
  static const int half[5] = {-61, 61, -60, 0, 61};
  symbol_out out;
  int n;
  char name[64];

  group("DATA symbols at 6 bits, scrambler, trellis, mapper and shaper");
  mz_model_init(4);
  mz_model_write_shp(0, 0, 0, 1024);
  mz_model_write_shp(0, 0, 5, 16384);
  mz_model_write_shp(0, 0, 2, 32);
  mz_model_write_shp(0, 1, 3, -1024);
  for (n = 0; n < 5; n++) {
    int bank = n == 3 ? 1 : 0;
    out = send(0, ST_DATA, 6, 0, valid[n], beats[n], bank);
    sprintf(name, "x of DATA symbol %d", n);
    check(name, out.x, level[n]);
    sprintf(name, "a of DATA symbol %d", n);
    check(name, mz_model_tx_level(0), level[n]);
    sprintf(name, "tx_data of DATA symbol %d", n);
    check(name, out.tx_data, 1);
    sprintf(name, "index of DATA symbol %d", n);
    check(name, mz_model_tx_data_index(0), n);
    if (bank == 0) {
      sprintf(name, "dac0 of DATA symbol %d", n);
      check(name, out.dac[0], level[n]);
      sprintf(name, "dac1 of DATA symbol %d", n);
      check(name, out.dac[1], n == 0 ? 0 : 16 * level[n - 1]);
      sprintf(name, "dac2 of DATA symbol %d rounds half up", n);
      check(name, out.dac[2], half[n]);
      sprintf(name, "dac3 of DATA symbol %d", n);
      check(name, out.dac[3], 0);
    } else {
      check("dac0 from bank 1", out.dac[0], 0);
      check("dac1 from bank 1", out.dac[1], 0);
      check("dac3 from bank 1", out.dac[3], -level[n]);
    }
  }

  out = send(0, ST_IDLE, 6, 0, 1, 0x3F, 0);
  check("IDLE sends zero", out.x, 0);
  check("IDLE is not DATA", out.tx_data, 0);
  check("IDLE has no DATA index", mz_model_tx_data_index(0), -1);
  check("IDLE dac0", out.dac[0], 0);
  check("IDLE dac1", out.dac[1], 16 * level[4]);

  out = send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  check("DATA after IDLE restarts the coder", out.x, level[0]);
  check("DATA after IDLE restarts the index", mz_model_tx_data_index(0), 0);

  mz_model_init(4);
  send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  send(0, ST_DATA, 6, 0, 1, 0x3E, 0);
  send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  send(0, ST_SILENCE, 6, 0, 0, 0, 0);
  out = send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  check("trellis state 1011 cleared in SILENCE", out.x, level[0]);

  group("DATA symbols at 3 bits");
  mz_model_init(4);
  out = send(0, ST_DATA, 3, 0, 1, 0x3F, 0);
  check("3-bit symbol 0 ignores the high beat bits", out.x, 1664);
  out = send(0, ST_DATA, 3, 0, 1, 0x00, 0);
  check("3-bit symbol 1", out.x, -1920);
  out = send(0, ST_DATA, 3, 0, 1, 0x02, 0);
  check("3-bit symbol 2", out.x, -640);
}

static void precoder_case(const char *name, int tap1, int beat, int want) {
  symbol_out out;

  mz_model_init(4);
  mz_model_write_pre_stage(0, 1, tap1);
  mz_model_pre_load(0);
  out = send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
  check("first master training symbol is -0.5", out.x, -0x400);
  out = send(0, ST_DATA, 6, 0, 1, beat, 0);
  check(name, out.x, want);
}

static void test_precoder(void) {
  symbol_out out;
  int n;

  group("precoder rounding and wrap");
  precoder_case("exactly +1.0 wraps to -1.0", 384, 0x3F, -2048);
  precoder_case("+1.0 after rounding half up wraps to -1.0", 380, 0x3F,
                -2048);
  precoder_case("just below rounding up to +1.0", 379, 0x3F, 2047);
  precoder_case("exactly -1.0 stays -1.0", -128, 0x00, -2048);
  precoder_case("-1.0 - 1/16 LSB rounds to -1.0", -129, 0x00, -2048);
  precoder_case("-1.0 - 1/2 LSB rounds up to -1.0", -132, 0x00, -2048);
  precoder_case("-1.0 - 5/8 LSB wraps to +1.0 - LSB", -133, 0x00, 2047);

  group("precoder banks and delay line");
  mz_model_init(4);
  mz_model_write_pre_stage(0, 1, 8192);
  send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
  out = send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  check("staging bank unused before the load", out.x, -1968);

  mz_model_init(4);
  mz_model_write_pre_stage(0, 64, 8192);
  mz_model_pre_load(0);
  for (n = 0; n < 64; n++) send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
  out = send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  check("tap 64 sees the first training symbol", out.x, -1968 + 1024);

  mz_model_init(4);
  mz_model_write_pre_stage(0, 64, 8192);
  mz_model_pre_load(0);
  send(0, ST_IDLE, 6, 0, 0, 0, 0);
  for (n = 0; n < 63; n++) send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
  out = send(0, ST_DATA, 6, 0, 1, 0x01, 0);
  check("tap 64 sees the zero of IDLE", out.x, -1968);

  group("shaper delay line length");
  mz_model_init(4);
  mz_model_write_shp(0, 1, 92, 16384);
  mz_model_write_shp(0, 1, 95, -16384);
  for (n = 0; n < 24; n++) out = send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 1);
  check("tap 23 of phase 0 sees the first symbol", out.dac[0], -16384);
  check("tap 23 of phase 3 sees the first symbol", out.dac[3], 16384);
  out = send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 1);
  check("tap 23 of phase 0 sees the second symbol", out.dac[0], -16384);
  for (n = 0; n < 13; n++) out = send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 1);
  check("tap 23 of phase 0 sees symbol 14", out.dac[0], 16384);

  group("shaper rounding and saturation");
  mz_model_init(4);
  mz_model_write_shp(0, 0, 0, 32767);
  mz_model_write_shp(0, 0, 4, 32767);
  mz_model_write_shp(0, 0, 1, -32768);
  mz_model_write_shp(0, 0, 5, -32768);
  mz_model_write_shp(0, 0, 2, 1);
  mz_model_write_shp(0, 0, 3, -1);
  mz_model_write_pre_stage(0, 1, 384);
  mz_model_pre_load(0);
  send(0, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
  out = send(0, ST_DATA, 6, 0, 1, 0x3F, 0);
  check("precoded -1.0 for the shaper", out.x, -2048);
  check("negative saturation", out.dac[0], -32768);
  check("positive saturation", out.dac[1], 32767);
  check("-2.0 LSB stays -2", out.dac[2], -2);
  check("+2.0 LSB stays 2", out.dac[3], 2);
}

/* Drive DFE_EXPORT and SWITCHOVER and read the frames back */
static void test_export(void) {
  static int taps[64];
  descrambler rx;
  symbol_out out;
  int frame;
  int n;
  int k;
  int bad;
  char name[80];

  group("export frames, marker and switch-over after a partial frame");
  mz_model_init(4);
  mz_model_set_role(1, MASTER);
  for (k = 0; k < 64; k++) {
    taps[k] = (int)((k * 0x3A5Bu + 0x8001u) & 0xFFFFu) - (k & 1 ? 0 : 0x10000);
    mz_model_write_export(1, k + 1, taps[k]);
  }
  descrambler_reset(&rx, MASTER);

  bad = 0;
  for (n = 0; n < 37; n++) {
    out = send(1, ST_ECHO_TRAIN, 6, 0, 0, 0, 0);
    if (descramble(&rx, out.x) != 0) bad++;
  }
  check("training carries e = 0", bad, 0);

  for (frame = 0; frame < 3; frame++) {
    static const int frame_bits[3] = {5, 4, 6};
    static const int frame_ack[3] = {0, 1, 1};
    int length = frame == 2 ? 500 : FRAME_LEN;
    int total = FRAME_LEN;
    unsigned e_bits[FRAME_LEN];
    uint8_t bytes[129];
    unsigned sync = 0;
    unsigned header = 0;
    unsigned crc = 0;
    int pos_ok = 1;

    for (n = 0; n < total; n++) {
      int state = n < length ? ST_DFE_EXPORT : ST_SWITCHOVER;
      int bits = n == 0 ? frame_bits[frame] : 3 + (n % 4);
      int ack = n == 0 ? frame_ack[frame] : (n & 1);
      out = send(1, state, bits, ack, 1, 0x3F, 0);
      e_bits[n] = (unsigned)descramble(&rx, out.x);
      if (mz_model_export_pos(1) != n || mz_model_tx_kind(1) != 2 ||
          out.tx_data != 0)
        pos_ok = 0;
    }
    sprintf(name, "frame %d positions and kind", frame);
    check(name, pos_ok, 1);

    for (n = 0; n < 32; n++) sync = (sync << 1) | e_bits[n];
    for (n = 32; n < 40; n++) header = (header << 1) | e_bits[n];
    for (n = 1064; n < 1080; n++) crc = (crc << 1) | e_bits[n];
    memset(bytes, 0, sizeof(bytes));
    for (n = 32; n < 1064; n++) {
      bytes[(n - 32) / 8] |= (uint8_t)(e_bits[n] << (7 - (n - 32) % 8));
    }

    sprintf(name, "frame %d sync word", frame);
    check(name, sync, 0x1ACFFC1D);
    sprintf(name, "frame %d header", frame);
    check(name, header,
          (unsigned)(frame_bits[frame] << 5 | frame_ack[frame] << 4));
    sprintf(name, "frame %d header getter", frame);
    check(name, mz_model_export_header(1), (long long)header);
    bad = 0;
    for (k = 0; k < 64; k++) {
      unsigned coef = (unsigned)bytes[1 + 2 * k] << 8 | bytes[2 + 2 * k];
      if (coef != ((unsigned)taps[k] & 0xFFFFu)) bad++;
    }
    sprintf(name, "frame %d coefficients", frame);
    check(name, bad, 0);
    sprintf(name, "frame %d CRC", frame);
    check(name, crc, crc_table_bytes(bytes, 129));
    sprintf(name, "frame %d CRC getter", frame);
    check(name, mz_model_export_crc(1), (long long)crc);
  }

  bad = 0;
  for (n = 0; n < MARKER_LEN; n++) {
    out = send(1, ST_SWITCHOVER, 6, 0, 1, 0x3F, 0);
    if (descramble(&rx, out.x) != 1 || mz_model_tx_kind(1) != 3 ||
        mz_model_marker_pos(1) != n || out.tx_data != 0)
      bad++;
  }
  check("marker of 128 symbols with e = 1", bad, 0);

  for (n = 0; n < 3; n++) {
    out = send(1, n < 2 ? ST_SWITCHOVER : ST_DATA, 6, 0, 1, 0x01, 0);
    sprintf(name, "DATA symbol %d after the marker", n);
    check(name, out.tx_data, 1);
    sprintf(name, "index of DATA symbol %d after the marker", n);
    check(name, mz_model_tx_data_index(1), n);
  }

  group("switch-over on an export frame boundary");
  mz_model_init(4);
  for (n = 0; n < FRAME_LEN; n++) send(0, ST_DFE_EXPORT, 6, 1, 0, 0, 0);
  check("last export symbol position", mz_model_export_pos(0), FRAME_LEN - 1);
  send(0, ST_SWITCHOVER, 6, 1, 0, 0, 0);
  check("marker starts at once", mz_model_tx_kind(0), 3);
  check("marker position 0", mz_model_marker_pos(0), 0);

  group("export frame restarts on re-entry");
  mz_model_init(4);
  for (n = 0; n < 100; n++) send(0, ST_DFE_EXPORT, 6, 1, 0, 0, 0);
  send(0, ST_IDLE, 6, 1, 0, 0, 0);
  send(0, ST_DFE_EXPORT, 6, 0, 0, 0, 0);
  check("first symbol of DFE_EXPORT is sync bit 0", mz_model_export_pos(0), 0);
  check("header taken at the restart", mz_model_export_header(0), 6 << 5);

  group("switch-over from DUPLEX_TRAIN on a slave");
  mz_model_init(4);
  mz_model_set_role(2, SLAVE);
  descrambler_reset(&rx, SLAVE);
  bad = 0;
  for (n = 0; n < 300; n++) {
    out = send(2, ST_DUPLEX_TRAIN, 6, 0, 0, 0, 0);
    if (descramble(&rx, out.x) != 0) bad++;
  }
  check("slave training carries e = 0", bad, 0);
  bad = 0;
  for (n = 0; n < MARKER_LEN; n++) {
    out = send(2, ST_SWITCHOVER, 6, 0, 1, 0x15, 0);
    if (descramble(&rx, out.x) != 1 || out.tx_data != 0) bad++;
  }
  check("slave marker at once", bad, 0);
  out = send(2, ST_SWITCHOVER, 6, 0, 1, 0x15, 0);
  check("DATA after the slave marker", out.tx_data, 1);
  check("index 0 after the slave marker", mz_model_tx_data_index(2), 0);
}

static void test_pairs(void) {
  symbol_out ref[40];
  symbol_out out;
  int n;
  int bad = 0;

  group("pair independence and pair reset");
  mz_model_init(4);
  mz_model_write_shp(0, 0, 0, 1024);
  for (n = 0; n < 40; n++)
    ref[n] = send(0, n < 20 ? ST_ECHO_TRAIN : ST_DATA, 5, 0, 1, n, 0);

  mz_model_init(4);
  mz_model_write_shp(0, 0, 0, 1024);
  mz_model_write_shp(3, 0, 0, 999);
  mz_model_write_pre_stage(3, 2, 777);
  mz_model_pre_load(3);
  mz_model_set_role(3, SLAVE);
  for (n = 0; n < 40; n++) {
    send(3, ST_DATA, 4, 0, 1, 3 * n, 0);
    out = send(0, n < 20 ? ST_ECHO_TRAIN : ST_DATA, 5, 0, 1, n, 0);
    if (out.x != ref[n].x || out.dac[0] != ref[n].dac[0]) bad++;
  }
  check("pair 0 unaffected by pair 3", bad, 0);

  mz_model_pair_reset(0);
  out = send(0, ST_ECHO_TRAIN, 5, 0, 0, 0, 0);
  check("training restarts after a pair reset", out.x, -0x400);
  check("shaper bank cleared by a pair reset", out.dac[0], 0);
  mz_model_pair_reset(3);
  out = send(3, ST_ECHO_TRAIN, 5, 0, 0, 0, 0);
  check("role kept over a pair reset", out.x, -0x400);
  for (n = 1; n < 12; n++) out = send(3, ST_ECHO_TRAIN, 5, 0, 0, 0, 0);
  check("slave symbol 11 after a pair reset", out.x, 0x400);
}

static void test_bad_calls(void) {
  int before;

  group("refused calls are counted");
  mz_model_init(2);
  before = mz_model_error_count();
  fprintf(stderr, "(the next four errors are expected)\n");
  mz_model_write_pre_stage(0, 0, 1);
  mz_model_write_export(1, 65, 1);
  mz_model_write_shp(2, 0, 0, 1);
  mz_model_set_role(0, 2);
  check("four refused calls", mz_model_error_count() - before, 4);
}

/* Receive side harness */

#define ST_FAIL 8
#define EC_TAPS 384
#define EC_LANES 16
#define PASS_SIZE 768
#define LINE_HISTORY 1024
#define COEF_MAX ((1 << 25) - 1)
#define COEF_MIN (-(1 << 25))
#define ECHO_MAX ((1 << 19) - 1)
#define ECHO_MIN (-(1 << 19))
#define GAIN_MAX ((1 << 28) - 1)
#define TX_ON_FULL 384

typedef struct {
  int echo0;
  int echo1;
  int res0;
  int res1;
  int dg0;
  int dg1;
  int delta0;
  int delta1;
  int g;
  int p;
  int products;
  int updates;
  int acc_sat;
  int coef_sat;
} rx_out;

/* Symbols of one pair as the tests see them, x[i] is x(n - i) */
typedef struct {
  int pair;
  int state;
  int x[LINE_HISTORY];
} line;

static void line_start(line *l, int pair) {
  memset(l, 0, sizeof(*l));
  l->pair = pair;
  l->state = ST_IDLE;
}

/* Form x(n) under the state of frame n - 1, and note the state of frame n */
static void line_send(line *l, int state) {
  symbol_out out = send(l->pair, l->state, 5, 0, 0, 0, 0);

  memmove(&l->x[1], &l->x[0], (LINE_HISTORY - 1) * sizeof(l->x[0]));
  l->x[0] = out.x;
  l->state = state;
}

static rx_out receive(int pair, int state, int d1, int d0, int started, int e,
                      int guard, int snap) {
  rx_out r;

  mz_model_rx_symbol(pair, state, d1, d0, started, e, guard, snap, &r.echo0,
                     &r.echo1, &r.res0, &r.res1, &r.dg0, &r.dg1, &r.delta0,
                     &r.delta1, &r.g, &r.p, &r.products, &r.updates,
                     &r.acc_sat, &r.coef_sat);
  return r;
}

/* One symbol with nothing received */
static rx_out quiet_symbol(line *l, int state) {
  line_send(l, state);
  return receive(l->pair, state, 0, 0, 1, 0, 0, 0);
}

static int sign_of(int x) { return x < 0 ? -1 : 1; }

static int64_t floor_shift(int64_t value, int shift) {
  return mz_model_asr64(value, shift);
}

static int64_t clamp(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : value > high ? high : value;
}

/* Step delta, sat24((g err + 2^19) >> 20), worked out here */
static int delta_by_hand(int g, int err) {
  return (int)clamp(floor_shift((int64_t)g * err + (1 << 19), 20),
                    -(1 << 23), (1 << 23) - 1);
}

static void read_all(int pair, int coef[2][EC_TAPS]) {
  int q;
  int k;

  for (q = 0; q < 2; q++) {
    for (k = 0; k < EC_TAPS; k++) coef[q][k] = mz_model_ec_read(pair, q, k);
  }
}

/* Nearest integer to 2^17 / (129 + 2i) */
static int64_t seed_by_hand(int i) {
  int64_t d = 129 + 2 * i;
  return ((int64_t)2 * 131072 + d) / (2 * d);
}

/* Seed and two Newton-Raphson steps in plain integers */
static int64_t y2_by_hand(int64_t divisor) {
  int p = 0;
  int64_t mn;
  int64_t s;
  int64_t y1;

  while ((divisor >> (p + 1)) != 0) p++;
  mn = divisor << (23 - p);
  s = seed_by_hand((int)((mn >> 17) & 63));
  y1 = (s * (((int64_t)1 << 26) - (mn >> 8) * s) + (1 << 16)) >> 17;
  return (y1 * (((int64_t)1 << 31) - ((mn * y1) >> 11)) + (1 << 27)) >> 28;
}

static void test_reciprocal(void) {
  static const uint32_t divisors[] = {
      1,        2,        3,        5,        16,       255,     256,
      1000,     65535,    65536,    2097168,  3145728,  703710,  8388607,
      8388608,  8388624,  8454143,  12345678, 16777215, 4194303, 11534336};
  mz_model_recip_steps r;
  uint32_t mn;
  uint32_t d;
  int64_t worst_y2 = 0;
  double worst_g = 0.0;
  int width_bad = 0;
  int y2_bad = 0;
  int g_bad = 0;
  int bad = 0;
  int i;

  group("NLMS seed table");
  mz_model_init(1);
  check("SEED[0]", mz_model_nlms_seed(0), 1016);
  check("SEED[1]", mz_model_nlms_seed(1), 1001);
  check("SEED[32]", mz_model_nlms_seed(32), 679);
  check("SEED[62]", mz_model_nlms_seed(62), 518);
  check("SEED[63]", mz_model_nlms_seed(63), 514);
  check("SEED[64] refused", mz_model_nlms_seed(64), -1);
  for (i = 0; i < 64; i++) bad += mz_model_nlms_seed(i) != seed_by_hand(i);
  check("all 64 entries round 2^17 / (129 + 2i)", bad, 0);

  group("NLMS reciprocal, worked examples");

  /* D = 16, eps alone: mn = 2^23, s = 1016, t1 = 2^15 1016 */
  check("D 16 y2", mz_model_nlms_recip(16, &r), 1048576);
  check("D 16 p", r.p, 4);
  check("D 16 mn", r.mn, 8388608);
  check("D 16 s", r.s, 1016);
  check("D 16 t1", r.t1, 33292288);
  check("D 16 u1", r.u1, 33816576);
  check("D 16 y1", r.y1, 262128);
  check("D 16 t2", r.t2, 1073676288);
  check("D 16 u2", r.u2, 1073807360);
  check("D 16 g saturates for gear 0", mz_model_nlms_gain(43690, 16),
        GAIN_MAX);

  /* D = 2^21 + 16, P = 0.25: g = 43690 2^31 / D = 44738218.67 */
  check("D 2^21+16 y2", mz_model_nlms_recip(2097168, &r), 1048568);
  check("D 2^21+16 t2", r.t2, 1073684479);
  check("D 2^21+16 g", mz_model_nlms_gain(43690, 2097168), 44738219);

  /* D = 3 2^20, mn = 1.5: s = SEED[32], 2^20 / 1.5 = 699050.67 */
  check("D 3*2^20 y2", mz_model_nlms_recip(3145728, &r), 699051);
  check("D 3*2^20 s", r.s, 679);
  check("D 3*2^20 y1", r.y1, 174758);
  check("D 3*2^20 g for mu 65535", mz_model_nlms_gain(65535, 3145728),
        44738581);

  /* D = 2^23 + 65535, the largest divisor the registers allow */
  check("D max y2", mz_model_nlms_recip(8454143, &r), 1040448);
  check("D max y1", r.y1, 260120);
  check("D max g for mu 65535", mz_model_nlms_gain(65535, 8454143), 16646914);
  check("D 2^23+16 g for mu 683", mz_model_nlms_gain(683, 8388624), 174848);

  /* D = 1 has p = 0 and no rounding shift */
  check("D 1 p", (mz_model_nlms_recip(1, &r), r.p), 0);
  check("D 1 g saturates", mz_model_nlms_gain(1, 1), GAIN_MAX);
  check("D 1 mu 0 gives 0", mz_model_nlms_gain(0, 1), 0);

  group("NLMS reciprocal against the steps worked out here");
  bad = 0;
  for (i = 0; i < (int)(sizeof(divisors) / sizeof(divisors[0])); i++) {
    if (mz_model_nlms_recip(divisors[i], &r) != y2_by_hand(divisors[i])) {
      printf("  y2 differs for D = %u\n", divisors[i]);
      bad++;
    }
  }
  for (i = 0; i < 2000; i++) {
    d = ((lcg_next() << 15) | lcg_next()) & 0xFFFFFFu;
    if (d == 0) d = 1;
    if (mz_model_nlms_recip(d, &r) != y2_by_hand(d)) bad++;
  }
  check("y2 for 2021 divisors", bad, 0);

  group("NLMS reciprocal over every mantissa");
  for (mn = 1u << 23; mn < 1u << 24; mn++) {
    int64_t error;

    mz_model_nlms_recip(mn, &r);
    if (r.t1 >= 1u << 26 || r.y1 >= 1u << 18 || r.t2 >= 1u << 31 ||
        r.y2 >= 1u << 21) {
      width_bad++;
    }

    /* y2 - 2^43 / mn, in units of 1 / mn LSB */
    error = (int64_t)r.y2 * mn - ((int64_t)1 << 43);
    if (error < 0) error = -error;
    if (error > worst_y2) worst_y2 = error;
    if (error > (int64_t)mn) y2_bad++;
  }
  check("t1, y1, t2 and y2 fit 26, 18, 31 and 21 bits", width_bad, 0);
  check("y2 within one LSB of 2^43 / mn", y2_bad, 0);
  printf("  worst y2 error %.3f LSB\n",
         (double)worst_y2 / (double)(1u << 24));

  group("NLMS gain against mu 2^31 / D for every D");
  for (d = 1; d < 1u << 24; d++) {
    unsigned mu = 1u + (d * 7919u) % 65535u;
    int64_t exact = (int64_t)mu << 31;
    int64_t g = mz_model_nlms_gain(mu, d);
    int64_t error = g * d - exact;
    int64_t bound = (exact >> 20) + d;

    if (error < 0) error = -error;
    if (g == GAIN_MAX) {
      if (exact < GAIN_MAX * (int64_t)d - bound) g_bad++;
    } else {
      if (error > bound) g_bad++;
      if (g >= 1 << 20 && (double)error / (double)exact > worst_g) {
        worst_g = (double)error / (double)exact;
      }
    }
  }
  check("g within 2^-20 of mu 2^31 / D plus half an LSB", g_bad, 0);
  printf("  worst relative g error %.3f 2^-20 for g of 2^20 and more\n",
         worst_g * (double)(1 << 20));
}

static void test_power(void) {
  line l;
  rx_out r;
  int64_t last;
  int over = 0;
  int rise = 0;
  int steps;
  int n;

  group("NLMS transmit power, worked examples");
  check("P 0 to 2^21 with x = 0.5, L = 8", mz_model_nlms_power(0, 0x400, 8),
        1 << 21);
  check("next P is 2^22 - 2^13",
        mz_model_nlms_power(1 << 21, -0x400, 8), (1 << 22) - (1 << 13));
  check("P 0 to 2^23 with L = 6", mz_model_nlms_power(0, -0x400, 6), 1 << 23);
  check("P 1 falls to 0", mz_model_nlms_power(1, 0, 8), 0);
  check("P 256 falls to 255", mz_model_nlms_power(256, 0, 8), 255);
  check("P 257 falls to 255", mz_model_nlms_power(257, 0, 8), 255);
  check("x = -1 from 0 gives 2^23", mz_model_nlms_power(0, -2048, 8), 1 << 23);
  check("x = -1 from 2^31 - 1 holds",
        mz_model_nlms_power(0x7FFFFFFFu, -2048, 8), 0x7FFFFFFF);
  check("x = -1 from 2^31 - 256 reaches 2^31 - 255",
        mz_model_nlms_power(0x7FFFFF00u, -2048, 8), 0x7FFFFF01);

  group("NLMS transmit power through training and silence");
  mz_model_init(1);
  line_start(&l, 0);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("P(1) = 0, x(1) silent", r.p, 0);
  check("g(1) saturates while P = 0", r.g, GAIN_MAX);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("P(2) = 2^21", r.p, 1 << 21);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("P(3) = 2^22 - 2^13", r.p, (1 << 22) - (1 << 13));
  for (n = 4; n < 4000; n++) {
    r = quiet_symbol(&l, ST_ECHO_TRAIN);
    if ((uint32_t)r.p > 1u << 29) over++;
  }
  check("P never above X = 2^29", over, 0);
  check("P settles within 2^8 of X", (1 << 29) - r.p < 256, 1);

  /* x of the first SILENCE frame was formed in ECHO_TRAIN */
  r = quiet_symbol(&l, ST_SILENCE);
  last = (uint32_t)r.p;
  for (steps = 0; steps < 20000 && r.p != 0; steps++) {
    r = quiet_symbol(&l, ST_SILENCE);
    if ((uint32_t)r.p > last) rise++;
    last = (uint32_t)r.p;
  }
  check("P never rises in silence", rise, 0);
  check("P reaches exactly zero", r.p, 0);
  check("within 4096 symbols", steps <= 4096, 1);
  printf("  P reached zero after %d silent symbols\n", steps);
  for (n = 0; n < 100; n++) r = quiet_symbol(&l, ST_SILENCE);
  check("P stays zero", r.p, 0);
}

/* Mean square of the filtered symbols in the decision states, and the gain
   of the decision source */
static void test_power_filtered(void) {
  mz_model_recip_steps steps;
  line l;
  rx_out r;
  uint32_t power = 0;
  int64_t want;
  int xf0_last = 0;
  int xf1_last = 0;
  int xf1_older = 0;
  int bad_p = 0;
  int bad_g = 0;
  int n;

  group("NLMS power of the filtered symbols, worked examples");
  check("xf 2.0 and 0 from 0 gives 2^15",
        mz_model_nlms_power_filtered(0, 0x1000, 0, 8), 1 << 15);
  check("xf -16 twice from 0 gives 2^22",
        mz_model_nlms_power_filtered(0, -32768, -32768, 8), 1 << 22);
  check("xf -16 twice from 2^30 holds",
        mz_model_nlms_power_filtered(1u << 30, -32768, -32768, 8), 1 << 30);
  check("xf 1 and -1 LSB from 0 stays 0",
        mz_model_nlms_power_filtered(0, 1, -1, 6), 0);
  mz_model_nlms_recip(8388624u, &steps);
  want = ((int64_t)683 * steps.y2 * 4 + ((int64_t)1 << (steps.p - 1))) >>
         steps.p;
  check("D 2^23+16 g of the decision source for mu 683",
        mz_model_nlms_gain_filtered(683, 8388624), want);
  check("one 512th of the residual source's g, within 1",
        (int)mz_model_nlms_gain(683, 8388624) / 512 - (int)want <= 1, 1);

  group("NLMS power follows the filtered symbols in DUPLEX_TRAIN");
  mz_model_init(1);
  mz_model_ec_set_ffe(0, 0, 3 << 18);
  mz_model_ec_set_ffe(0, 1, -(1 << 17));
  mz_model_ec_set_ffe(0, 4, 1 << 16);
  line_start(&l, 0);
  for (n = 1; n <= 400; n++) {
    r = quiet_symbol(&l, ST_ECHO_TRAIN);
    power = mz_model_nlms_power(power, l.x[0], 8);
    xf1_older = xf1_last;
    xf0_last = mz_model_ec_xf(0, 0);
    xf1_last = mz_model_ec_xf(0, 1);
  }
  check("P follows x(n) in ECHO_TRAIN", r.p, (int)power);
  for (n = 0; n < 1000; n++) {
    r = quiet_symbol(&l, ST_DUPLEX_TRAIN);
    power = mz_model_nlms_power_filtered(power, xf0_last, xf1_older, 8);
    if ((uint32_t)r.p != power) bad_p++;
    if ((uint32_t)r.g !=
        mz_model_nlms_gain_filtered(683u, (power >> 8) + 16u)) {
      bad_g++;
    }
    xf1_older = xf1_last;
    xf0_last = mz_model_ec_xf(0, 0);
    xf1_last = mz_model_ec_xf(0, 1);
  }
  check("P(n) from xf_0(n - 1) and xf_1(n - 2) in DUPLEX_TRAIN", bad_p, 0);
  check("g(n) of the decision source from that P", bad_g, 0);
  printf("  P %u after 1,000 DUPLEX_TRAIN symbols, g %d\n", power, r.g);
}

static void test_front_end(void) {
  line l;
  rx_out r;

  group("receiver front end, worked examples");
  mz_model_init(1);
  mz_model_rx_set_dc_shift(0, 8);
  line_start(&l, 0);

  /* Before the FIFO starts s is zero and D holds */
  line_send(&l, ST_IDLE);
  r = receive(0, ST_IDLE, 1000, 1000, 0, 0, 0, 0);
  check("dg_1 zero before the start", r.dg1, 0);
  check("dg_0 zero before the start", r.dg0, 0);

  /* Phase 1 sees D = 0, phase 0 sees D = 256000, rounded to 4 */
  line_send(&l, ST_IDLE);
  r = receive(0, ST_IDLE, 1000, 1000, 1, 0, 0, 0);
  check("dg_1 = 8 w with D = 0", r.dg1, 8000);
  check("residual_1 = dg_1 without echo", r.res1, 8000);
  check("dg_0 = 8 (1000 - 4)", r.dg0, 7968);
  check("residual_0 = dg_0 without echo", r.res0, 7968);

  /* D = 511000 rounds to 8, then D = 765003 rounds to 12 */
  line_send(&l, ST_IDLE);
  r = receive(0, ST_IDLE, 1000, 1000, 1, 0, 0, 0);
  check("third sample sees D = 511000", r.dg1, 8 * (1000 - 8));
  check("fourth sample sees D = 765003", r.dg0, 8 * (1000 - 12));

  /* Gain 1.5 at both rails, DC estimate out of the way */
  mz_model_init(1);
  mz_model_rx_set_dc_shift(0, 24);
  mz_model_rx_set_gain(0, 0x3000);
  line_start(&l, 0);
  line_send(&l, ST_IDLE);
  r = receive(0, ST_IDLE, -1001, 333, 1, 0, 0, 0);
  check("gain 1.5 on -1001", r.dg1, -12012);
  check("gain 1.5 on 333", r.dg0, 3996);
  mz_model_rx_set_gain(0, 0xFFFF);
  line_send(&l, ST_IDLE);
  r = receive(0, ST_IDLE, 32767, -32768, 1, 0, 0, 0);
  check("dg saturates high", r.dg1, ECHO_MAX);
  check("dg saturates low", r.dg0, ECHO_MIN);

  /* (1 0x2001 + 2^9) >> 10 = 8, and -1 gives -8 */
  mz_model_rx_set_gain(0, 0x2001);
  line_send(&l, ST_IDLE);
  r = receive(0, ST_IDLE, 1, -1, 1, 0, 0, 0);
  check("gain rounding on 1", r.dg1, 8);
  check("gain rounding on -1", r.dg0, -8);
}

/* Known echo path: d_0(n) = x(n - 5) / 4 and d_1(n) = x(n - 3) / 8 */
static void echo_path(const line *l, int *d1, int *d0) {
  *d0 = 4 * l->x[5];
  *d1 = 2 * l->x[3];
}

static void test_echo_training(void) {
  line l;
  rx_out r;
  int64_t early0 = 0;
  int64_t early1 = 0;
  int64_t late0 = 0;
  int64_t late1 = 0;
  int64_t window[12];
  int falling = 0;
  int stray = 0;
  int coef[2][EC_TAPS];
  int d0;
  int d1;
  int n;
  int k;

  group("echo path learned in ECHO_TRAIN");
  mz_model_init(1);
  mz_model_rx_set_dc_shift(0, 24);
  line_start(&l, 0);
  memset(window, 0, sizeof(window));
  for (n = 1; n <= 6144; n++) {
    line_send(&l, ST_ECHO_TRAIN);
    echo_path(&l, &d1, &d0);
    r = receive(0, ST_ECHO_TRAIN, d1, d0, 1, 0, 0, 0);
    if (n > 385 && n <= 385 + 256) {
      early0 += (int64_t)r.res0 * r.res0;
      early1 += (int64_t)r.res1 * r.res1;
    }
    if (n > 6144 - 256) {
      late0 += (int64_t)r.res0 * r.res0;
      late1 += (int64_t)r.res1 * r.res1;
    }
    if (n > 385 && (n - 386) / 512 < 12) {
      window[(n - 386) / 512] += (int64_t)r.res0 * r.res0;
    }
  }
  printf("  residual power early %lld and %lld, late %lld and %lld\n",
         (long long)early0, (long long)early1, (long long)late0,
         (long long)late1);
  check("residual_0 power falls by 50 dB", late0 * 100000 < early0, 1);
  check("residual_1 power falls by 50 dB", late1 * 100000 < early1, 1);
  for (k = 1; k < 8; k++) falling += window[k] <= window[k - 1];
  check("residual_0 power falls in each of 7 windows", falling, 7);

  read_all(0, coef);
  printf("  c0,5 = %d, c1,2 = %d\n", coef[0][5], coef[1][2]);
  check("c0,5 within 2^-10 of 0.25", coef[0][5] > (1 << 21) - (1 << 11) &&
                                         coef[0][5] < (1 << 21) + (1 << 11),
        1);
  check("c1,2 within 2^-10 of 0.125", coef[1][2] > (1 << 20) - (1 << 10) &&
                                          coef[1][2] < (1 << 20) + (1 << 10),
        1);
  for (k = 0; k < EC_TAPS; k++) {
    if (k != 5 && (coef[0][k] > 2048 || coef[0][k] < -2048)) stray++;
    if (k != 2 && (coef[1][k] > 1024 || coef[1][k] < -1024)) stray++;
  }
  check("every other tap stays near zero", stray, 0);
}

static void test_tx_on_hold(void) {
  line l;
  rx_out r;
  int bad = 0;
  int status;
  int n;

  group("384-symbol hold after the transmitter turns on");
  mz_model_init(1);
  line_start(&l, 0);
  l.state = ST_ECHO_TRAIN;
  for (n = 1; n <= 385; n++) {
    r = quiet_symbol(&l, ST_ECHO_TRAIN);
    status = mz_model_ec_status(0);
    if (r.products != PASS_SIZE) bad++;
    if ((status >> 16) != (n < TX_ON_FULL ? n : TX_ON_FULL)) bad++;
    if (n < 385 && (r.updates != 0 || (status & 8) != 0)) bad++;
  }
  check("F(n) counts and passes 1 to 384 hold", bad, 0);
  check("pass 385 updates every coefficient", r.updates, PASS_SIZE);
  check("EC_STATUS of pass 385", mz_model_ec_status(0), (384 << 16) | 8);

  /* One SILENCE frame, so x(387) is silent and the count starts again */
  r = quiet_symbol(&l, ST_SILENCE);
  check("pass 386 still updates, F(385) = 384", r.updates, PASS_SIZE);
  check("F(386) = 384, x(386) formed in ECHO_TRAIN",
        mz_model_ec_status(0) >> 16, 384);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("pass 387 holds, symbol 386 has no source", r.updates, 0);
  check("F(387) = 0 for a silent symbol", mz_model_ec_status(0) >> 16, 0);
  bad = 0;
  for (n = 388; n <= 387 + 384; n++) {
    r = quiet_symbol(&l, ST_ECHO_TRAIN);
    if (r.updates != 0) bad++;
  }
  check("passes 388 to 771 hold", bad, 0);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("pass 772 updates, F(771) = 384", r.updates, PASS_SIZE);

  group("guard, freeze and snapshot hold single passes");
  line_send(&l, ST_ECHO_TRAIN);
  r = receive(0, ST_ECHO_TRAIN, 0, 0, 1, 0, 1, 0);
  check("pass with symbol 772 in a guard still updates", r.updates, PASS_SIZE);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("next pass holds for the guard", r.updates, 0);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("updates resume", r.updates, PASS_SIZE);
  mz_model_ec_set_freeze(0, 1);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("freeze holds the pass", r.updates, 0);
  check("UPDATING clear", mz_model_ec_status(0) & 8, 0);
  mz_model_ec_set_freeze(0, 0);
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("updates resume after freeze", r.updates, PASS_SIZE);
  line_send(&l, ST_ECHO_TRAIN);
  r = receive(0, ST_ECHO_TRAIN, 0, 0, 1, 0, 0, 1);
  check("snapshot holds the pass", r.updates, 0);
  check("products still counted", r.products, PASS_SIZE);
}

static void test_gears(void) {
  static const int gear_mu[4] = {40000, 20000, 10000, 5000};
  static const int want_status_gear[8] = {0, 0, 0, 1, 1, 3, 3, 3};
  line l;
  rx_out r;
  int bad_gear = 0;
  int bad_g = 0;
  int n;
  int i;

  group("gear schedule in ECHO_TRAIN");
  mz_model_init(1);
  for (i = 0; i < 4; i++) mz_model_ec_set_mu_gear(0, i, gear_mu[i]);
  mz_model_ec_set_gear_len(0, 0, 3);
  mz_model_ec_set_gear_len(0, 1, 2);
  mz_model_ec_set_gear_len(0, 2, 0);
  mz_model_ec_set_mu_track(0, 777);
  mz_model_ec_set_eps(0, 300);
  line_start(&l, 0);
  l.state = ST_ECHO_TRAIN;
  for (n = 1; n <= 384; n++) r = quiet_symbol(&l, ST_ECHO_TRAIN);

  /*
   * Pass 385 is the first to write, so mu(385) to mu(389) see counts 1 to
   * 5 and take gears 0, 0, 1, 1, 3 (length 2 is zero). EC_STATUS after
   * pass n shows the gear of mu(n - 1).
   */
  for (n = 385; n <= 392; n++) {
    int count = n - 384;
    int gear = count < 3 ? 0 : count < 5 ? 1 : 3;
    uint32_t divisor;

    r = quiet_symbol(&l, ST_ECHO_TRAIN);
    divisor = ((uint32_t)r.p >> 8) + 300u;
    if ((mz_model_ec_status(0) & 3) != want_status_gear[n - 385]) bad_gear++;
    if ((uint32_t)r.g != mz_model_nlms_gain((unsigned)gear_mu[gear], divisor)) {
      bad_g++;
    }
  }
  check("EC_STATUS.GEAR follows mu(n - 1)", bad_gear, 0);
  check("g(n) uses the gear of the count after pass n", bad_g, 0);

  /* A held pass does not advance the count */
  mz_model_ec_set_gear_len(0, 2, 100);
  line_send(&l, ST_ECHO_TRAIN);
  r = receive(0, ST_ECHO_TRAIN, 0, 0, 1, 0, 0, 1);
  check("snapshot pass keeps count 8, gear 2",
        (uint32_t)r.g,
        mz_model_nlms_gain(10000u, ((uint32_t)r.p >> 8) + 300u));

  /* Outside ECHO_TRAIN the tracking mu, and GEAR shows 0 */
  r = quiet_symbol(&l, ST_DUPLEX_TRAIN);
  check("tracking mu in DUPLEX_TRAIN", (uint32_t)r.g,
        mz_model_nlms_gain_filtered(777u, ((uint32_t)r.p >> 8) + 300u));
  r = quiet_symbol(&l, ST_DUPLEX_TRAIN);
  check("GEAR 0 and DECISION after a DUPLEX_TRAIN symbol",
        mz_model_ec_status(0) & 7, 4);

  /* Entering ECHO_TRAIN clears the count, so gear 0 again */
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("count cleared on entry to ECHO_TRAIN", (uint32_t)r.g,
        mz_model_nlms_gain(40000u, ((uint32_t)r.p >> 8) + 300u));
}

static void test_update_arithmetic(void) {
  line l;
  rx_out r;
  rx_out prev;
  int before[2][EC_TAPS];
  int after[2][EC_TAPS];
  int e_prev = 0;
  int bad = 0;
  int sats = 0;
  int n;
  int q;
  int k;

  group("residual-source update of one pass, worked here");
  mz_model_init(1);
  mz_model_rx_set_dc_shift(0, 24);
  line_start(&l, 0);
  memset(&prev, 0, sizeof(prev));
  for (n = 1; n <= 500; n++) {
    int d1;
    int d0;
    int want0;
    int want1;

    line_send(&l, ST_ECHO_TRAIN);
    echo_path(&l, &d1, &d0);
    read_all(0, before);
    r = receive(0, ST_ECHO_TRAIN, d1, d0, 1, 0, 0, 0);
    if (n < 386) {
      prev = r;
      continue;
    }

    /* delta_0(n - 1) from g(n - 1) r_0(n - 1), delta_1 from r_1(n) */
    want0 = delta_by_hand(prev.g, prev.res0);
    want1 = delta_by_hand(prev.g, r.res1);
    if (r.delta0 != want0 || r.delta1 != want1) bad++;
    read_all(0, after);
    for (q = 0; q < 2; q++) {
      int delta = q == 0 ? want0 : want1;
      for (k = 0; k < EC_TAPS; k++) {
        int64_t step = floor_shift((int64_t)delta * l.x[1 + k] + (1 << 17), 18);
        int64_t sum = before[q][k] + step;
        if (after[q][k] != clamp(sum, COEF_MIN, COEF_MAX)) bad++;
        if (sum > COEF_MAX || sum < COEF_MIN) sats++;
      }
    }
    if (r.coef_sat != 0 || r.updates != PASS_SIZE) bad++;
    prev = r;
  }
  check("115 passes: deltas and every coefficient", bad, 0);
  check("no saturation on the way", sats, 0);

  group("coefficient saturation at both rails");
  line_send(&l, ST_ECHO_TRAIN);
  for (k = 0; k < EC_TAPS; k++) {
    mz_model_ec_write(0, 0, k, COEF_MAX);
    mz_model_ec_write(0, 1, k, COEF_MIN);
  }
  {
    int d1;
    int d0;

    echo_path(&l, &d1, &d0);
    prev = receive(0, ST_ECHO_TRAIN, d1, d0, 1, 0, 0, 0);
  }
  check("written pass counts no update", prev.updates, 0);
  line_send(&l, ST_ECHO_TRAIN);
  read_all(0, before);
  {
    int d1;
    int d0;
    int want_sat = 0;
    int want0;
    int want1;

    echo_path(&l, &d1, &d0);
    r = receive(0, ST_ECHO_TRAIN, d1, d0, 1, 0, 0, 0);
    read_all(0, after);
    want0 = delta_by_hand(prev.g, prev.res0);
    want1 = delta_by_hand(prev.g, r.res1);
    bad = 0;
    for (q = 0; q < 2; q++) {
      int delta = q == 0 ? want0 : want1;
      for (k = 0; k < EC_TAPS; k++) {
        int64_t step = floor_shift((int64_t)delta * l.x[1 + k] + (1 << 17), 18);
        int64_t sum = before[q][k] + step;
        if (after[q][k] != clamp(sum, COEF_MIN, COEF_MAX)) bad++;
        if (sum > COEF_MAX || sum < COEF_MIN) want_sat++;
      }
    }
    printf("  deltas %d and %d, %d saturated updates\n", want0, want1,
           want_sat);
    check("every coefficient of the saturating pass", bad, 0);
    check("both rails reached", want_sat > 100, 1);
    check("CNT_EC_COEF_SAT increment", r.coef_sat, want_sat);
  }

  group("decision-source update with filtered symbols");
  mz_model_init(1);
  line_start(&l, 0);
  l.state = ST_DUPLEX_TRAIN;
  mz_model_ec_set_ffe(0, 0, 1 << 18);
  mz_model_ec_set_ffe(0, 1, -(1 << 18));
  memset(&prev, 0, sizeof(prev));
  bad = 0;
  for (n = 1; n <= 420; n++) {
    int e = (int)(lcg_next() & 0x1FFF) - 0x1000;
    int want;

    line_send(&l, ST_DUPLEX_TRAIN);
    read_all(0, before);
    r = receive(0, ST_DUPLEX_TRAIN, 0, 0, 1, e, 0, 0);
    if (mz_model_ec_xf(0, 0) != l.x[0] || mz_model_ec_xf(0, 1) != -l.x[0]) {
      bad++;
    }
    if (n >= 386) {
      /* m_0 = xf_0(n - 1 - k) = x(n - 1 - k)
         m_1 = xf_1(n - 2 - k) = -x(n - 2 - k) */
      want = delta_by_hand(prev.g, e_prev * 8);
      if (r.delta0 != want || r.delta1 != want) bad++;
      if (r.updates != PASS_SIZE) bad++;
      read_all(0, after);
      for (k = 0; k < EC_TAPS; k++) {
        int64_t step0 =
            floor_shift((int64_t)want * l.x[1 + k] + (1 << 17), 18);
        int64_t step1 =
            floor_shift((int64_t)want * -l.x[2 + k] + (1 << 17), 18);

        if (after[0][k] != clamp(before[0][k] + step0, COEF_MIN, COEF_MAX)) {
          bad++;
        }
        if (after[1][k] != clamp(before[1][k] + step1, COEF_MIN, COEF_MAX)) {
          bad++;
        }
      }
    }
    prev = r;
    e_prev = e;
  }
  check("35 passes: xf, deltas and every coefficient", bad, 0);
  check("EC_STATUS shows DECISION and UPDATING", mz_model_ec_status(0),
        (384 << 16) | 12);

  group("filtered symbol rounding and saturation");
  mz_model_ec_set_ffe(0, 0, (1 << 23) - 1);
  mz_model_ec_set_ffe(0, 1, 0);
  mz_model_ec_set_ffe(0, 3, 3 << 16);
  line_send(&l, ST_DUPLEX_TRAIN);
  receive(0, ST_DUPLEX_TRAIN, 0, 0, 1, 0, 0, 0);
  check("xf_0 saturates or reaches -32768",
        mz_model_ec_xf(0, 0), l.x[0] > 0 ? 32767 : -32768);
  check("xf_1 = 0.75 x(n - 1)", mz_model_ec_xf(0, 1),
        floor_shift((int64_t)(3 << 16) * l.x[1] + (1 << 17), 18));
}

/* Queue a coefficient for the next pass, sign-matched to x(n - k) */
static void write_matched(const line *l, int q, int k, int magnitude,
                          int negate) {
  /* The pass after next reads x(n - k), and l->x[0] is x(n - 1) now */
  int sign = sign_of(l->x[k - 1]) * (negate ? -1 : 1);
  mz_model_ec_write(0, q, k, sign * magnitude);
}

/* Passes with x on and no error source, counting what they saturate */
static int passes_seen;
static int acc_sat_seen;

static rx_out idle_pass(line *l, int d0) {
  rx_out r;

  line_send(l, ST_ECHO_TRAIN);
  r = receive(0, ST_IDLE, 0, d0, 1, 0, 0, 0);
  passes_seen++;
  acc_sat_seen += r.acc_sat;
  return r;
}

/* Clear every coefficient, then leave x(n - 1) formed for the writes */
static void case_start(line *l) {
  int q;
  int k;

  for (q = 0; q < 2; q++) {
    for (k = 0; k < EC_TAPS; k++) mz_model_ec_write(0, q, k, 0);
  }
  idle_pass(l, 0);
  line_send(l, ST_ECHO_TRAIN);
}

/* Writing pass n - 1, then the measured pass n */
static rx_out case_run(line *l, rx_out *writing, int d0) {
  rx_out r;

  *writing = receive(0, ST_IDLE, 0, 0, 1, 0, 0, 0);
  passes_seen++;
  acc_sat_seen += writing->acc_sat;
  r = idle_pass(l, d0);
  return r;
}

static void test_acc_saturation(void) {
  line l;
  rx_out r;
  rx_out writing;
  int prod;
  int upd;
  int acc;
  int coef;
  int row;
  int k;

  group("lane accumulators and estimate saturation");
  mz_model_init(1);
  line_start(&l, 0);
  l.state = ST_ECHO_TRAIN;
  passes_seen = 0;
  acc_sat_seen = 0;
  for (k = 0; k < 400; k++) idle_pass(&l, 0);

  /* Every lane of phase 0 at the top rail, phase 1 at the bottom. The
     coefficients are +-(2^25 - 1), because +2^25 does not fit. */
  case_start(&l);
  for (k = 1; k < EC_TAPS; k++) {
    write_matched(&l, 0, k, COEF_MAX, 0);
    write_matched(&l, 1, k, COEF_MAX, 1);
  }
  r = case_run(&l, &writing, 0);
  check("writing pass filters with the old values", writing.echo0, 0);
  check("writing pass counts no saturation", writing.acc_sat, 0);
  check("echo_0 at the top rail", r.echo0, ECHO_MAX);
  check("echo_1 at the bottom rail", r.echo1, ECHO_MIN);
  check("both halves saturated", mz_model_ec_pass_half_sat(0), 2);

  /* Sixteen single products of 2^35 - 2^10: no lane, only the estimate */
  case_start(&l);
  for (k = 1; k <= 16; k++) write_matched(&l, 0, k, COEF_MAX, 0);
  r = case_run(&l, &writing, 0);
  check("estimate alone saturates", r.echo0, ECHO_MAX);
  check("one half counted", mz_model_ec_pass_half_sat(0), 1);
  check("echo_1 zero", r.echo1, 0);

  /*
   * Products are +-(2^35 - 2^10). Lane 1 runs into the top rail at row 16
   * and row 23 takes one product off. Lane 2 adds 15 negative products and
   * lane 3 adds 2^34, so S = 2^34 + 2^14 - 1 and the estimate is 2^18.
   * Phase 1 is the mirror, S = -2^34 - 2^14, estimate -2^18. Without the
   * rail, or in another row order, both estimates saturate.
   */
  case_start(&l);
  for (row = 0; row < 23; row++) {
    write_matched(&l, 0, 16 * row + 1, COEF_MAX, 0);
    write_matched(&l, 1, 16 * row + 1, COEF_MAX, 1);
  }
  write_matched(&l, 0, 16 * 23 + 1, COEF_MAX, 1);
  write_matched(&l, 1, 16 * 23 + 1, COEF_MAX, 0);
  for (row = 0; row < 15; row++) {
    write_matched(&l, 0, 16 * row + 2, COEF_MAX, 1);
    write_matched(&l, 1, 16 * row + 2, COEF_MAX, 0);
  }
  write_matched(&l, 0, 3, 1 << 24, 0);
  write_matched(&l, 1, 3, 1 << 24, 1);
  r = case_run(&l, &writing, 0);
  check("top rail then back: echo_0 = 2^18", r.echo0, 1 << 18);
  check("bottom rail then back: echo_1 = -2^18", r.echo1, -(1 << 18));
  check("both lanes counted", mz_model_ec_pass_half_sat(0), 2);

  /* Round half up: +2^15 gives 1, -2^15 gives 0, -2^15 - 2^10 gives -1 */
  case_start(&l);
  write_matched(&l, 0, 7, 32, 0);
  write_matched(&l, 1, 7, 32, 1);
  r = case_run(&l, &writing, 0);
  check("product 2^15 rounds to 1", r.echo0, 1);
  check("product -2^15 rounds to 0", r.echo1, 0);
  check("no saturation", mz_model_ec_pass_half_sat(0), 0);
  case_start(&l);
  write_matched(&l, 0, 9, 1 << 21, 0);
  write_matched(&l, 1, 383, 33, 1);
  r = case_run(&l, &writing, 0);
  check("0.25 times 0.5 is 2^15", r.echo0, 1 << 15);
  check("product -33 2^10 rounds to -1", r.echo1, -1);

  group("residual saturation");
  case_start(&l);
  for (k = 1; k < EC_TAPS; k++) write_matched(&l, 0, k, COEF_MAX, 0);
  mz_model_rx_set_gain(0, 0xFFFF);
  r = case_run(&l, &writing, -32768);
  check("dg_0 at the bottom rail", r.dg0, ECHO_MIN);
  check("echo_0 at the top rail", r.echo0, ECHO_MAX);
  check("residual_0 saturates", r.res0, ECHO_MIN);

  group("saturation and work totals");
  mz_model_ec_totals(0, &prod, &upd, &acc, &coef);
  check("CNT_EC_ACC_SAT adds every half", acc, acc_sat_seen);
  check("EC_PROD_TOTAL", prod, passes_seen * PASS_SIZE);
  check("EC_UPD_TOTAL, no source", upd, 0);
  printf("  %d passes, %d saturated halves\n", passes_seen, acc_sat_seen);
  mz_model_ec_clear_counters(0);
  mz_model_ec_totals(0, &prod, &upd, &acc, &coef);
  check("counters cleared", prod | upd | acc | coef, 0);
}

static void test_coef_window(void) {
  line l;
  rx_out r;
  int word;
  int lane;
  int base;
  int field;
  int ok;
  int bit;
  int n;

  group("echo coefficient window and RAM rows");
  mz_model_init(2);
  line_start(&l, 1);
  mz_model_ec_set_ffe(1, 0, 1 << 18);
  mz_model_ec_set_ffe(1, 1, 1 << 17);
  l.state = ST_ECHO_TRAIN;
  for (n = 1; n <= 390; n++) {
    line_send(&l, ST_ECHO_TRAIN);
    r = receive(1, ST_ECHO_TRAIN, 2 * l.x[3], 4 * l.x[5], 1, 0, 0, 0);
  }

  /* A write drops that coefficient's update and lands in the write-back */
  mz_model_ec_write(1, 1, 200, 0x3FFFFFF);
  mz_model_ec_write(1, 0, 5, 0x1234567);
  line_send(&l, ST_ECHO_TRAIN);
  r = receive(1, ST_ECHO_TRAIN, 2 * l.x[3], 4 * l.x[5], 1, 0, 0, 0);
  check("two written coefficients are not counted", r.updates, PASS_SIZE - 2);
  check("write of 0x3FFFFFF reads -1", mz_model_ec_read(1, 1, 200), -1);
  check("write of 0x1234567 reads back", mz_model_ec_read(1, 0, 5),
        0x1234567);
  mz_model_ec_write(1, 0, 5, 0x2000000);
  check("next pass still reads the old value", mz_model_ec_read(1, 0, 5),
        0x1234567);

  /* Row 24 + 12, lane 8 holds phase 1 tap 200; x_old is x(n - 200) */
  line_send(&l, ST_ECHO_TRAIN);
  r = receive(1, ST_ECHO_TRAIN, 2 * l.x[3], 4 * l.x[5], 1, 0, 0, 0);
  check("top bit of a 26-bit write is the sign", mz_model_ec_read(1, 0, 5),
        -(1 << 25));
  lane = 200 % EC_LANES;
  base = 54 * lane;
  for (field = 0; field < 3; field++) {
    static const int pos[3] = {0, 26, 38};
    static const int width[3] = {26, 12, 16};
    int64_t value = 0;
    int64_t want;

    for (bit = 0; bit < width[field]; bit++) {
      int at = base + pos[field] + bit;
      word = mz_model_ec_ram_word(1, at / 32, 24 + 200 / EC_LANES);
      value |= (int64_t)(((unsigned)word >> (at % 32)) & 1u) << bit;
    }
    value -= (value >> (width[field] - 1)) << width[field];
    want = field == 0   ? mz_model_ec_read(1, 1, 200)
           : field == 1 ? l.x[200]
                        : floor_shift((int64_t)(1 << 17) * l.x[201 + 1] +
                                          (1 << 17),
                                      18);
    ok = value == want;
    check(field == 0   ? "RAM coefficient field"
          : field == 1 ? "RAM x_old field holds x(n - k)"
                       : "RAM xf_old field holds xf_1(n - 2 - k)",
          ok, 1);
  }
  check("word 48 refused", mz_model_ec_ram_word(1, 0, 48), 0);
  check("pair 0 untouched", mz_model_ec_read(0, 0, 5), 0);
}

static void test_echo_reset(void) {
  line l;
  rx_out r;
  int before;
  int prod;
  int upd;
  int acc;
  int coef;
  int n;

  group("pair reset of the receive side");
  mz_model_init(1);
  mz_model_ec_set_eps(0, 5000);
  mz_model_ec_set_leak(0, 6);
  line_start(&l, 0);
  l.state = ST_ECHO_TRAIN;
  for (n = 1; n <= 500; n++) {
    line_send(&l, ST_ECHO_TRAIN);
    r = receive(0, ST_ECHO_TRAIN, 2 * l.x[3], 4 * l.x[5], 1, 0, 0, 0);
  }
  check("coefficients learned before the reset",
        mz_model_ec_read(0, 0, 5) != 0, 1);
  mz_model_pair_reset(0);
  check("coefficients cleared", mz_model_ec_read(0, 0, 5), 0);
  mz_model_ec_totals(0, &prod, &upd, &acc, &coef);
  check("counters cleared", prod + upd, 0);
  check("EC_STATUS cleared", mz_model_ec_status(0), 0);

  /* Leak 6 and eps 5000 stay: P(1) = 0, then 2^29 >> 6 */
  line_start(&l, 0);
  l.state = ST_ECHO_TRAIN;
  r = quiet_symbol(&l, ST_ECHO_TRAIN);
  check("first symbol after the reset", r.p, 1 << 23);
  check("g with eps 5000 kept", (uint32_t)r.g,
        mz_model_nlms_gain(43690u, (1u << 15) + 5000u));

  group("receive calls out of order are refused");
  before = mz_model_error_count();
  fprintf(stderr, "(the next three errors are expected)\n");
  receive(0, ST_IDLE, 0, 0, 1, 0, 0, 0);
  line_send(&l, ST_IDLE);
  receive(0, 9, 0, 0, 1, 0, 0, 0);
  mz_model_ec_set_leak(0, 9);
  check("three refused calls", mz_model_error_count() - before, 3);
}


/* Feed pair 1 through the unit entry with what pass n of pair 0 used */
static void test_unit_matches_pair(void) {
  line l;
  rx_out r;
  int xf0_last = 0;
  int xf1_last = 0;
  int xf1_older = 0;
  int mismatches = 0;
  int acc_pair = 0;
  int acc_unit = 0;
  int upd_total = 0;
  int decision_passes = 0;
  int d0;
  int d1;
  int n;
  int k;

  group("unit-level pass follows the receive call");
  mz_model_init(2);
  mz_model_rx_set_dc_shift(0, 24);
  mz_model_ec_set_ffe(0, 0, 1 << 18);
  mz_model_ec_set_ffe(0, 3, -(1 << 16));
  mz_model_ec_set_ffe(0, 6, 1 << 15);
  line_start(&l, 0);
  for (n = 1; n <= 1200; n++) {
    int state = n < 700 ? ST_ECHO_TRAIN : ST_DUPLEX_TRAIN;
    int status;
    int u[6];
    int e = (int)(lcg_next() % 4001u) - 2000;

    line_send(&l, state);
    echo_path(&l, &d1, &d0);
    r = receive(0, state, d1, d0, 1, e, 0, 0);
    status = mz_model_ec_status(0);
    decision_passes += (status >> 2) & 1;
    mz_model_ec_unit_pass(1, l.x[0], xf0_last, xf1_older, r.delta0, r.delta1,
                          (status >> 3) & 1, (status >> 2) & 1, 0, 0, &u[0],
                          &u[1], &u[2], &u[3], &u[4], &u[5]);
    mismatches += u[0] != r.echo0 || u[1] != r.echo1 ||
                  u[2] != r.products || u[3] != r.updates ||
                  u[5] != r.coef_sat;
    acc_pair += r.acc_sat;
    acc_unit += u[4];
    upd_total += u[3];
    xf1_older = xf1_last;
    xf0_last = mz_model_ec_xf(0, 0);
    xf1_last = mz_model_ec_xf(0, 1);
  }
  check("estimates and counts of 1200 passes agree", mismatches, 0);
  check("passes with the decision source", decision_passes > 400, 1);
  check("updates were written", upd_total > 100 * PASS_SIZE, 1);
  check("saturation counts agree", acc_unit, acc_pair);
  for (k = 0; k < EC_TAPS; k++) {
    mismatches += mz_model_ec_read(0, 0, k) != mz_model_ec_read(1, 0, k);
    mismatches += mz_model_ec_read(0, 1, k) != mz_model_ec_read(1, 1, k);
  }
  check("coefficients agree", mismatches, 0);
}

static int unit_echo(int pair, int x, int xf0, int xf1, int delta0,
                     int delta1, int update, int decision, int snap,
                     int *out) {
  mz_model_ec_unit_pass(pair, x, xf0, xf1, delta0, delta1, update, decision,
                        snap, 0, &out[0], &out[1], &out[2], &out[3], &out[4],
                        &out[5]);
  return out[0];
}

static void test_unit_reduced(void) {
  int out[6];
  int rails[6];
  int64_t want;
  int before;
  int x[200];
  int n;
  int k;

  group("unit-level pass with four lanes");
  mz_model_init(1);
  mz_model_ec_unit_config(0, 4);
  memset(x, 0, sizeof(x));

  /* Taps 0 to 95 of each phase, window index 96 q + k */
  for (n = 0; n < 100; n++) {
    memmove(&x[1], &x[0], (200 - 1) * sizeof(x[0]));
    x[0] = (int)(lcg_next() % 4096u) - 2048;
    unit_echo(0, x[0], 0, 0, 0, 0, 0, 0, 0, out);
  }
  for (k = 0; k < 96; k++) {
    mz_model_ec_write(0, 0, k, (int)(lcg_next() % 8192u) - 4096);
    mz_model_ec_write(0, 1, k, 1000 * k);
  }
  before = mz_model_error_count();
  fprintf(stderr, "(the next error is expected)\n");
  mz_model_ec_write(0, 0, 96, 1);
  check("tap 96 refused", mz_model_error_count() - before, 1);
  memmove(&x[1], &x[0], (200 - 1) * sizeof(x[0]));
  x[0] = 1024;
  unit_echo(0, x[0], 0, 0, 0, 0, 0, 0, 0, out);
  check("written pass counts 192 products", out[2], 192);
  memmove(&x[1], &x[0], (200 - 1) * sizeof(x[0]));
  x[0] = -2048;
  unit_echo(0, x[0], 0, 0, 0, 0, 0, 0, 0, out);
  want = 0;
  for (k = 0; k < 96; k++) want += (int64_t)mz_model_ec_read(0, 1, k) * x[k];
  check("echo_1 is the 96-tap sum", out[1],
        floor_shift(want + (1 << 15), 16));

  /* Residual update, delta 2^22 on x_old, which adds 16 x(n - 1 - k) */
  for (k = 0; k < 96; k++) mz_model_ec_write(0, 0, k, 0);
  memmove(&x[1], &x[0], (200 - 1) * sizeof(x[0]));
  x[0] = 0;
  unit_echo(0, x[0], 0, 0, 0, 0, 0, 0, 0, out);
  memmove(&x[1], &x[0], (200 - 1) * sizeof(x[0]));
  x[0] = 0;
  unit_echo(0, x[0], 0, 0, 1 << 22, 0, 1, 0, 0, out);
  check("updates of the phase-0 and phase-1 halves", out[3], 192);
  check("tap 10 moved by 16 x(n - 11)", mz_model_ec_read(0, 0, 10),
        16 * x[11]);
  unit_echo(0, 0, 0, 0, 1 << 22, 0, 1, 0, 1, out);
  check("snapshot holds every update", out[3], 0);

  /* Decision update at the top rail of delta and xf */
  for (n = 0; n < 40; n++) {
    unit_echo(0, 0, 32767, -32768, (1 << 23) - 1, (1 << 23) - 1, 1, 1, 0,
              out);
  }
  mz_model_ec_unit_rails(0, &rails[0], &rails[1], &rails[2], &rails[3],
                         &rails[4], &rails[5]);
  check("phase 0 tap 0 at the top rail", mz_model_ec_read(0, 0, 0), COEF_MAX);
  check("phase 1 tap 0 at the bottom rail", mz_model_ec_read(0, 1, 0),
        COEF_MIN);
  check("saturated updates counted", out[5] > 0 && out[5] == rails[0] +
                                                                rails[1], 1);
  check("both coefficient rails seen", rails[0] > 0 && rails[1] > 0, 1);

  /* Clearing pass */
  mz_model_ec_unit_pass(0, 5, 5, 5, 5, 5, 1, 1, 0, 1, &out[0], &out[1],
                        &out[2], &out[3], &out[4], &out[5]);
  check("clearing pass counts nothing", out[2] + out[3] + out[4] + out[5], 0);
  check("clearing pass zeroes the taps", mz_model_ec_read(0, 1, 0), 0);
}

/* Trellis decoder */
#define VIT_B 8128
#define VIT_WRAP 131072

typedef struct {
  int valid;
  int beat;
  int bits;
  int growth;
} vit_out;

static vit_out vit_send(int pair, int y, int bits, int first, int far_master) {
  vit_out out;

  mz_model_vit_symbol(pair, y, bits, first, far_master, &out.valid, &out.beat,
                      &out.bits, &out.growth);
  return out;
}

static void branch_case(int y, int bits, const int *metric,
                        const unsigned *uncoded) {
  char name[80];
  int j;

  for (j = 0; j < 4; j++) {
    unsigned t = 99;
    sprintf(name, "BM_%d of y = %d at %d bits", j, y, bits);
    check(name, mz_model_vit_branch(y, bits, j, &t), metric[j]);
    sprintf(name, "t_%d of y = %d at %d bits", j, y, bits);
    check(name, t, uncoded[j]);
  }
}

static void test_branch_metrics(void) {
  /* 16-PAM, h = 2048, A_j = -30720, -26624, -22528, -18432, rho LSB 64 */
  static const int zero3[4] = {496, 4560, 4656, 528};
  static const unsigned zero3_t[4] = {2, 2, 1, 1};
  static const int below3[4] = {528, 4656, 4560, 496};
  static const unsigned below3_t[4] = {2, 2, 1, 1};
  static const int point3[4] = {0, 2016, 8128, 2080};
  static const unsigned point3_t[4] = {0, 0, 0, 3};
  /* 32-PAM, h = 1024, A_0 = -31744: y at A_0 + 4h and one LSB below */
  static const int mid4[4] = {8128, 2080, 0, 2016};
  static const unsigned mid4_t[4] = {1, 0, 0, 0};
  static const int under4[4] = {8128, 2016, 0, 2080};
  static const unsigned under4_t[4] = {0, 0, 0, 0};
  /* 128-PAM, h = 256, A_j = -32512, -32000, -31488, -30976, rho LSB 8 */
  static const int hundred6[4] = {190, 3486, 5886, 990};
  static const unsigned hundred6_t[4] = {16, 16, 15, 15};
  static const int point6[4] = {0, 2016, 8128, 2080};
  static const unsigned point6_t[4] = {0, 0, 0, 31};
  unsigned t;

  group("branch metrics worked by hand");

  /* y = 0 at 3 bits: r_j = -h, -3h, 3h, h */
  branch_case(0, 3, zero3, zero3_t);

  /* One LSB lower: rho_0 = floor(-2049 / 64) = -33 mirrors rho_3 above */
  branch_case(-1, 3, below3, below3_t);

  /* The lowest level: the nearest subset 3 point wraps to the top level */
  branch_case(-30720, 3, point3, point3_t);

  /* Half way between two subset 0 points, both give B */
  branch_case(-31744 + 4096, 4, mid4, mid4_t);
  branch_case(-31744 + 4095, 4, under4, under4_t);

  /* y = 100 at 6 bits: r_j = -156, -668, 868, 356 */
  branch_case(100, 6, hundred6, hundred6_t);

  /* Three turns of the extended constellation above the lowest level */
  branch_case(-32512 + 3 * 65536, 6, point6, point6_t);
  branch_case(-32512 - 7 * 65536, 6, point6, point6_t);

  /* 64-PAM, A_2 = -30208, rho LSB 16: rho = 3 and -4 give the same metric */
  check("BM_2 of A_2 + 53 at 5 bits", mz_model_vit_branch(-30208 + 53, 5, 2, &t),
        6);
  check("BM_2 of A_2 - 53 at 5 bits", mz_model_vit_branch(-30208 - 53, 5, 2, &t),
        6);
  check("t_2 of A_2 - 53", t, 0);
  check("BM_2 of A_2 - 48 at 5 bits", mz_model_vit_branch(-30208 - 48, 5, 2, &t),
        3);
}

static void test_trellis_branches(void) {
  unsigned next;
  int formula_ok = 1;

  group("trellis predecessors against the decoder's formula");
  for (next = 0; next < 16; next++) {
    unsigned s0 = next & 1u;
    unsigned s1 = (next >> 1) & 1u;
    unsigned s2 = (next >> 2) & 1u;
    unsigned s3 = (next >> 3) & 1u;
    unsigned kept;

    for (kept = 0; kept < 2; kept++) {
      unsigned pred;
      unsigned input;
      unsigned subset;
      unsigned want = (s2 << 3) | (kept << 2) | ((s0 ^ s3) << 1) | s3;

      mz_model_vit_branch_of(next, kept, &pred, &input, &subset);
      if (pred != want || input != (s1 ^ kept) ||
          subset != 2 * (s1 ^ kept) + s3)
        formula_ok = 0;
    }
  }
  check("predecessor, input and subset of all 32 branches", formula_ok, 1);
}

static void test_acs_rules(void) {
  uint32_t pm[16];
  uint32_t next[16];
  int metric[4];
  unsigned survivors;
  int s;

  group("add-compare-select, ties and the best state");

  /* Symbol 0 at y = A_0, 3 bits, from the start metrics */
  metric[0] = 0;
  metric[1] = 2016;
  metric[2] = 8128;
  metric[3] = 2080;
  pm[0] = 0;
  for (s = 1; s < 16; s++) pm[s] = 16256;
  survivors = mz_model_vit_acs(pm, metric, next);
  check("state 0 after y = A_0", next[0], 0);
  check("state 2 after y = A_0", next[2], 8128);
  check("state 1 after y = A_0", next[1], 16256);
  check("state 6 after y = A_0", next[6], 16256);
  check("state 9 after y = A_0", next[9], 16256 + 2016);
  check("state 2 keeps predecessor 0", (survivors >> 2) & 1u, 0);
  check("best state after y = A_0", mz_model_vit_best_state(next), 0);

  /* Symbol 1 at y = A_2: state 1 ties, 8128 + 8128 from state 2 and 16256 +
     0 from state 6 */
  memcpy(pm, next, sizeof(pm));
  metric[0] = 8128;
  metric[1] = 2080;
  metric[2] = 0;
  metric[3] = 2016;
  survivors = mz_model_vit_acs(pm, metric, next);
  check("tied state 1 keeps the metric", next[1], 16256);
  check("tied state 1 keeps s2 = 0", (survivors >> 1) & 1u, 0);
  check("state 3 takes state 2", next[3], 8128);
  check("state 3 keeps s2 = 0", (survivors >> 3) & 1u, 0);

  /* A tie with the s2 = 1 candidate first in no way changes the rule */
  for (s = 0; s < 16; s++) pm[s] = 500;
  pm[2] = 700;
  metric[0] = 300;
  metric[1] = 0;
  metric[2] = 500;
  metric[3] = 0;
  survivors = mz_model_vit_acs(pm, metric, next);
  check("state 1 tie, 700 + 300 against 500 + 500", next[1], 1000);
  check("state 1 tie keeps s2 = 0", (survivors >> 1) & 1u, 0);
  check("state 3, 700 + 500 against 500 + 300", next[3], 800);
  check("state 3 takes s2 = 1", (survivors >> 3) & 1u, 1);

  /* Modular comparison across the wrap */
  check("131071 is less than 0", mz_model_vit_less(131071, 0), 1);
  check("0 is not less than 131071", mz_model_vit_less(0, 131071), 0);
  check("0 is less than 65535", mz_model_vit_less(0, 65535), 1);
  check("65535 is not less than 0", mz_model_vit_less(65535, 0), 0);
  check("130000 is less than 100", mz_model_vit_less(130000, 100), 1);
  check("equal metrics are not less", mz_model_vit_less(77, 77), 0);

  /* State 0: 130000 + 0 against 131000 + 172, which wraps to 100. State 8:
     131000 + 300 against 130990 + 200, both wrap */
  for (s = 0; s < 16; s++) pm[s] = 131000;
  pm[0] = 130000;
  pm[7] = 130990;
  metric[0] = 0;
  metric[1] = 300;
  metric[2] = 172;
  metric[3] = 200;
  survivors = mz_model_vit_acs(pm, metric, next);
  check("state 0 keeps 130000 over the wrapped 100", next[0], 130000);
  check("state 0 keeps s2 = 0 at the wrap", survivors & 1u, 0);
  check("state 8 keeps the wrapped 118 over 228", next[8], 118);
  check("state 8 takes s2 = 1 at the wrap", (survivors >> 8) & 1u, 1);

  /* Best state: the smallest across the wrap, the lowest on a tie */
  for (s = 0; s < 16; s++) pm[s] = 2000;
  pm[5] = 131000;
  pm[9] = 131000;
  check("best of 131000 at states 5 and 9 and 2000", mz_model_vit_best_state(pm),
        5);
  pm[5] = 2000;
  check("best of 131000 at state 9 and 2000", mz_model_vit_best_state(pm), 9);
  for (s = 0; s < 16; s++) pm[s] = 40;
  check("best of 16 equal metrics", mz_model_vit_best_state(pm), 0);
  pm[0] = 41;
  pm[14] = 39;
  pm[15] = 39;
  check("best of two tied at 39", mz_model_vit_best_state(pm), 14);
}

/* Send rate and payload through the model transmitter and back */
static int vit_loop(int tx_pair, int rx_pair, int role, const int *rate,
                    int symbols, int noise, int *bad_bits, int *bad_data) {
  static int payload[4096];
  int released = 0;
  int n;

  *bad_bits = 0;
  *bad_data = 0;
  mz_model_set_role(tx_pair, role);
  send(tx_pair, ST_IDLE, 6, 0, 0, 0, 0);
  for (n = 0; n < symbols; n++) {
    int bits = rate[n];
    int turns = (int)(lcg_next() % 15) - 7;
    int jitter = noise ? (int)(lcg_next() % (2 * noise + 1)) - noise : 0;
    int y;
    vit_out out;

    payload[n] = (int)(lcg_next() & 0x3F);
    send(tx_pair, ST_DATA, bits, 0, 1, payload[n], 0);
    y = mz_model_tx_level(tx_pair) * 16 + turns * 65536 + jitter;
    out = vit_send(rx_pair, y, bits, n == 0, role == MASTER);
    if (!out.valid) continue;
    released++;
    if (out.bits != rate[n - 47]) (*bad_bits)++;
    if (out.beat != (payload[n - 47] & ((1 << rate[n - 47]) - 1)))
      (*bad_data)++;
  }
  return released;
}

static void test_decoder(void) {
  static int rate[4096];
  int bad_bits;
  int bad_data;
  int bits;
  int role;
  int n;
  int sum;
  char name[80];
  vit_out out;

  group("trellis decoder on noiseless and lightly noisy symbols");
  mz_model_init(4);

  /* Symbol 0 at y = A_0: the best metric stays 0 */
  out = vit_send(0, -30720, 3, 1, 1);
  check("growth of symbol 0 at y = A_0", out.growth, 0);
  check("no beat for symbol 0", out.valid, 0);
  check("metric of state 9 after symbol 0", mz_model_vit_metric(0, 9), 18272);
  out = vit_send(0, -22528, 3, 0, 1);
  check("growth of symbol 1 at y = A_2", out.growth, 0);
  check("best state after A_0, A_2", mz_model_vit_best(0), 2);

  /* Noiseless at each rate and role, with a random turn per symbol */
  for (bits = 3; bits <= 6; bits++) {
    for (role = MASTER; role <= SLAVE; role++) {
      for (n = 0; n < 600; n++) rate[n] = bits;
      sprintf(name, "beats released at %d bits, role %d", bits, role);
      check(name, vit_loop(1, 0, role, rate, 600, 0, &bad_bits, &bad_data),
            600 - 47);
      sprintf(name, "noiseless decode at %d bits, role %d", bits, role);
      check(name, bad_data, 0);
      sprintf(name, "bit counts at %d bits, role %d", bits, role);
      check(name, bad_bits, 0);
    }

    /* Noise within a quarter of the level spacing */
    vit_loop(1, 0, SLAVE, rate, 600, (1 << (14 - bits)) / 2, &bad_bits,
             &bad_data);
    sprintf(name, "decode with noise below h / 2 at %d bits", bits);
    check(name, bad_data, 0);
  }

  /* Rate changes every few symbols, each beat keeps its own rate */
  for (n = 0; n < 2000; n++) {
    rate[n] = n < 47 ? 3 : (n / (1 + (int)(lcg_next() % 3))) % 4 + 3;
  }
  rate[47] = 6;
  check("beats across rate changes",
        vit_loop(1, 0, MASTER, rate, 2000, 0, &bad_bits, &bad_data), 2000 - 47);
  check("each beat carries its own rate", bad_bits, 0);
  check("data across rate changes", bad_data, 0);

  /* Symbol 47 at 6 bits releases symbol 0 at 3 bits */
  mz_model_init(4);
  for (n = 0; n < 47; n++) vit_send(0, -30720, 3, n == 0, 1);
  out = vit_send(0, -32512, 6, 0, 1);
  check("symbol 47 releases a beat", out.valid, 1);
  check("that beat has symbol 0's 3 bits", out.bits, 3);

  /* Growth sums to the best metric through many wraps */
  mz_model_init(4);
  sum = 0;
  for (n = 0; n < 3000; n++) {
    int y = (int)(lcg_next() % 65536) - 32768;
    out = vit_send(0, y, 3 + n % 4, n == 0, 0);
    if (out.growth < 0 || out.growth > VIT_B) break;
    sum += out.growth;
  }
  check("growth within [0, B] on random y", n, 3000);
  check("growth adds up to the best metric",
        sum % VIT_WRAP, mz_model_vit_metric(0, mz_model_vit_best(0)));
  check("best metric wrapped many times", sum / VIT_WRAP > 10, 1);

  /* Clear discards the stream */
  out = vit_send(0, 0, 3, 1, 0);
  check("symbol 0 after a restart releases nothing", out.valid, 0);
  mz_model_vit_reset(0);
  check("metrics cleared", mz_model_vit_metric(0, 5), 0);
}

/* Sequencer: one symbol with the export flags clear */
#define SEQ_SHORT_SEG3 4
#define SEQ_SHORT_SEG5 3
#define SEQ_SHORT_EXPORT_TIMEOUT 7
#define SEQ_LOUD 8192
#define SEQ_LEVEL_RESET 0x4000

/* One frame of a manual pair, returning MON_PM_GROWTH after its update */
static int growth_step(int pair, int forced, int valid, int growth, int rx_data,
                       int far_marker) {
  int next;
  int events;

  mz_model_seq_symbol(pair, MASTER, 1, 1, forced, 0, 0, 0, valid, growth, rx_data, 0, 0,
                      far_marker, 0, 0, &next, &events);
  return mz_model_seq_monitor(pair, MZ_MODEL_MON_PM_GROWTH);
}

static int seq_step(int pair, int role, int dg0, int res0, int e, int *events) {
  int next;
  mz_model_seq_symbol(pair, role, 0, 0, -1, dg0, res0, e, 0, 0, 0, 0, 0, 0,
                      0, 0, &next, events);
  return next;
}

/* Frames spent in each state until the state differs from the given one */
static int seq_run(int pair, int role, int state, int res0, int limit,
                   int *next, int *events) {
  int frames = 0;
  do {
    *next = seq_step(pair, role, 0, res0, 0, events);
    frames++;
  } while (*next == state && frames < limit);
  return frames;
}

/* Smallest residual that lifts MON_PWR_ED to the reset level, so that the
   next quiet symbol is below it again */
static int seq_answer_res(int pair) {
  int64_t power = (uint32_t)mz_model_seq_monitor(pair, MZ_MODEL_MON_PWR_ED);
  int res = 0;
  while (power + ((((int64_t)res * res) >> 6) - power) / 64 < SEQ_LEVEL_RESET && res < SEQ_LOUD) {
    res++;
  }
  return res;
}

/* A segment with the far end heard in its last symbol only */
static int seq_run_answered(int pair, int role, int state, int len, int e, int *next,
                            int *events) {
  int frames = 0;
  do {
    *next = seq_step(pair, role, 0, frames + 1 == len ? seq_answer_res(pair) : 0, e, events);
    frames++;
  } while (*next == state && frames < 100);
  return frames;
}

static int seq_far_answered(int pair, int *next, int *events) {
  return seq_run_answered(pair, MASTER, ST_FAR_TRAIN, SEQ_SHORT_SEG3, 0, next, events);
}

static void seq_short_segments(int pair) {
  mz_model_seq_set(pair, 0x1C0, 3);
  mz_model_seq_set(pair, 0x1C4, 5);
  mz_model_seq_set(pair, 0x1C8, SEQ_SHORT_SEG3);
  mz_model_seq_set(pair, 0x1CC, 6);
  mz_model_seq_set(pair, 0x1D0, SEQ_SHORT_SEG5);
  mz_model_seq_set(pair, 0x1D4, 2);
  mz_model_seq_set(pair, 0x1DC, 40);
  mz_model_seq_set(pair, 0x1F0, 4);
  mz_model_seq_set(pair, 0x02C, 1);
}

static void test_sequencer(void) {
  int next;
  int events;
  int frames;
  int64_t power;

  group("sequencer and monitors");
  mz_model_init(4);

  /* Check the monitor update against the formula */
  next = seq_step(0, MASTER, 1000, -300, 200, &events);
  check("monitor D, first symbol", mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_D),
        (1000 * 1000 >> 6) >> 10);
  check("monitor R, first symbol", mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_R),
        (300 * 300 >> 6) >> 10);
  check("monitor E, first symbol", mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_E),
        (200 * 200) >> 10);
  check("monitor ED, first symbol", mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_ED),
        (300 * 300 >> 6) >> 6);
  power = (300 * 300 >> 6) >> 6;
  next = seq_step(0, MASTER, 0, 0, 0, &events);
  check("monitor ED decays with a rounding-down shift",
        mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_ED), power + ((0 - power) >> 6) - 0);
  check("IDLE without ENABLE", next, ST_IDLE);
  power = mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_D);
  next = seq_step(0, MASTER, -0x80000, 0, 0, &events);
  check("monitor D saturates V at 2^32 - 1", mz_model_seq_monitor(0, MZ_MODEL_MON_PWR_D),
        power + ((0xFFFFFFFFll - power) >> 10));

  /* Walk a master through every segment with short lengths */
  mz_model_pair_reset(1);
  seq_short_segments(1);
  mz_model_seq_set(1, 0x1E4, 0);
  check("master leaves IDLE", seq_step(1, MASTER, 0, 0, 0, &events), ST_SILENCE);
  check("segment 1", mz_model_seq_status(1) & 0xF, 1);
  frames = seq_run(1, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("master quiet for 2 x SEQ_QUIET symbols", frames, 6);
  check("master to ECHO_TRAIN", next, ST_ECHO_TRAIN);
  check("guard in the first symbols", (mz_model_seq_status(1) >> 6) & 1, 1);
  check("guard flag for the receive call", mz_model_seq_guard(1), 1);
  frames = seq_run(1, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  check("segment 2 length", frames, 5);
  check("master to FAR_TRAIN", next, ST_FAR_TRAIN);
  frames = seq_far_answered(1, &next, &events);
  check("segment 3 length", frames, 4);
  check("answered segment 3 goes on to ECHO_TRAIN", next, ST_ECHO_TRAIN);
  check("segment 4", mz_model_seq_status(1) & 0xF, 4);
  frames = seq_run(1, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  check("segment 4 length", frames, 6);
  check("ERLE check passes at SEQ_ERLE_MIN 0", next, ST_DUPLEX_TRAIN);
  frames = seq_run_answered(1, MASTER, ST_DUPLEX_TRAIN, SEQ_SHORT_SEG5, 0, &next, &events);
  check("segment 5 length", frames, 3);
  check("DFE_EXPORT after the MSE check", next, ST_DFE_EXPORT);
  check("export entry event", events, MZ_MODEL_SEQ_EXPORT_ENTRY);
  check("segment 6 in DFE_EXPORT", mz_model_seq_status(1) & 0xF, 6);
  mz_model_seq_symbol(1, MASTER, 0, 0, -1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      &next, &events);
  check("DFE_EXPORT without the far end's frame", next, ST_DFE_EXPORT);
  check("segment 6 while DFE_EXPORT waits", mz_model_seq_status(1) & 0xF, 6);

  /* Take the handshake and the switch-over, then lose the signal */
  mz_model_seq_symbol(1, MASTER, 0, 0, -1, 0, 0, 0, 0, 0, 0, 1, 0, 1, 1, 0,
                      &next, &events);
  check("marker counts as the acknowledge", next, ST_SWITCHOVER);
  mz_model_seq_symbol(1, MASTER, 0, 0, -1, 0, 0, 0, 0, 0, 1, 1, 0, 1, 1, 1,
                      &next, &events);
  check("DATA once both ends send and receive DATA", next, ST_DATA);
  check("segment 7 in DATA", mz_model_seq_status(1) & 0xF, 7);
  frames = seq_run(1, MASTER, ST_DATA, 0, 100, &next, &events);
  check("loss after SEQ_LOS_COUNT quiet symbols", frames, 4);
  check("loss returns to SILENCE", next, ST_SILENCE);
  check("loss event", events, MZ_MODEL_SEQ_SIGNAL_LOST);

  /* A slave waits for onset without a time limit */
  mz_model_pair_reset(2);
  seq_short_segments(2);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  frames = seq_run(2, SLAVE, ST_SILENCE, 0, 200, &next, &events);
  check("slave waits in SILENCE past the timeout", frames, 200);
  check("slave ONSET_WAIT", (mz_model_seq_status(2) >> 4) & 1, 1);
  next = seq_step(2, SLAVE, 0, 40000, 0, &events);
  check("slave onset on the first loud symbol", next, ST_FAR_TRAIN);
  check("slave segment 2", mz_model_seq_status(2) & 0xF, 2);

  /* A loud symbol restarts the slave's guard, which arms only after SEQ_QUIET quiet symbols */
  mz_model_pair_reset(2);
  seq_short_segments(2);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  check("slave quiet for less than its guard", (mz_model_seq_status(2) >> 4) & 1, 0);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("loud symbol before the guard is no onset", next, ST_SILENCE);
  check("loud symbol reads as ENERGY", (mz_model_seq_status(2) >> 5) & 1, 1);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  check("guard restarted by the loud symbol", (mz_model_seq_status(2) >> 4) & 1, 0);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  check("slave arms after SEQ_QUIET quiet symbols", (mz_model_seq_status(2) >> 4) & 1, 1);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("onset once armed", next, ST_FAR_TRAIN);

  /* A loud symbol restarts the master's count of 2 x SEQ_QUIET */
  mz_model_pair_reset(3);
  seq_short_segments(3);
  seq_step(3, MASTER, 0, 0, 0, &events);
  for (frames = 0; frames < 5; frames++) seq_step(3, MASTER, 0, 0, 0, &events);
  next = seq_step(3, MASTER, 0, SEQ_LOUD, 0, &events);
  check("master stays silent after a loud symbol", next, ST_SILENCE);
  frames = seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("master needs 2 x SEQ_QUIET quiet symbols after it", frames, 6);
  check("master to ECHO_TRAIN after the restart", next, ST_ECHO_TRAIN);

  /* An unanswered segment 3 sends the master back to SILENCE without a failure */
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  frames = seq_run(3, MASTER, ST_FAR_TRAIN, 0, 100, &next, &events);
  check("unanswered segment 3 lasts SEQ_SEG3", frames, SEQ_SHORT_SEG3);
  check("unanswered segment 3 retries from SILENCE", next, ST_SILENCE);
  check("retry raises no event", events, 0);
  check("retry in segment 1 without a cause", mz_model_seq_status(3) & 0x70F, 1);
  frames = seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("retry waits 2 x SEQ_QUIET again", frames, 6);
  check("retry starts ECHO_TRAIN again", next, ST_ECHO_TRAIN);

  /* A quiet DUPLEX_TRAIN sends the master back to SILENCE ahead of the MSE check */
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_far_answered(3, &next, &events);
  mz_model_seq_set(3, 0x1E4, 0);
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  mz_model_seq_set(3, 0x1E8, 0);
  frames = seq_run(3, MASTER, ST_DUPLEX_TRAIN, 0, 100, &next, &events);
  check("quiet DUPLEX_TRAIN lasts SEQ_SEG5", frames, SEQ_SHORT_SEG5);
  check("quiet DUPLEX_TRAIN returns to SILENCE", next, ST_SILENCE);
  check("quiet DUPLEX_TRAIN is no failure", (mz_model_seq_status(3) >> 8) & 7, 0);
  mz_model_seq_set(3, 0x1E8, 0x00040000);
  mz_model_seq_set(3, 0x1E4, 31623);

  /* A quiet segment 2 sends the slave back at SEQ_COUNT = SEQ_GUARD + 2^ED_SHIFT */
  mz_model_pair_reset(2);
  seq_short_segments(2);
  mz_model_seq_set(2, 0x1C4, 100);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  seq_run(2, SLAVE, ST_SILENCE, 0, 100, &next, &events);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("slave onset for the segment 2 check", next, ST_FAR_TRAIN);
  frames = seq_run(2, SLAVE, ST_FAR_TRAIN, 0, 200, &next, &events);
  check("slave checks the master at SEQ_GUARD + 2^ED_SHIFT", frames, 2 + 64 + 1);
  check("quiet segment 2 returns the slave to SILENCE", next, ST_SILENCE);
  mz_model_seq_set(2, 0x1C4, 5);

  /* The master's silence timeout counts against 2 x SEQ_QUIET */
  mz_model_pair_reset(3);
  seq_short_segments(3);
  mz_model_seq_set(3, 0x1C0, 25);
  seq_step(3, MASTER, 0, 0, 0, &events);
  frames = seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("master quiet for 40 symbols against 50 times out", frames, 40);
  check("master timeout fails", next, ST_FAIL);
  mz_model_pair_reset(2);
  seq_short_segments(2);
  mz_model_seq_set(2, 0x1C0, 25);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  frames = seq_run(2, SLAVE, ST_SILENCE, 0, 60, &next, &events);
  check("slave arms at 25 quiet symbols and waits", frames, 60);
  check("slave ONSET_WAIT after 25", (mz_model_seq_status(2) >> 4) & 1, 1);
  mz_model_pair_reset(3);
  mz_model_seq_set(3, 0x1C0, 3);

  /* Fail by silence timeout and by the ERLE check */
  mz_model_pair_reset(3);
  seq_short_segments(3);
  seq_step(3, MASTER, 0, 0, 0, &events);
  frames = seq_run(3, MASTER, ST_SILENCE, 40000, 100, &next, &events);
  check("silence timeout length", frames, 40);
  check("silence timeout fails", next, ST_FAIL);
  check("FAIL event", events, MZ_MODEL_SEQ_FAIL);
  check("cause 1", (mz_model_seq_status(3) >> 8) & 7, 1);
  check("FAIL holds", seq_step(3, MASTER, 0, 0, 0, &events), ST_FAIL);

  mz_model_pair_reset(3);
  seq_short_segments(3);
  mz_model_seq_set(3, 0x1E4, 5);
  seq_step(3, MASTER, 0, 0, 0, &events);
  seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_far_answered(3, &next, &events);
  do {
    next = seq_step(3, MASTER, 2000, 1000, 0, &events);
  } while (next == ST_ECHO_TRAIN);
  check("ERLE check fails at 6 dB against 5", next, ST_FAIL);
  check("cause 2", (mz_model_seq_status(3) >> 8) & 7, 2);
  mz_model_pair_reset(3);
  check("pair reset clears the cause", mz_model_seq_status(3), 0);

  /* Fail by the MSE check and by the export timeout */
  seq_short_segments(3);
  mz_model_seq_set(3, 0x1E4, 0);
  mz_model_seq_set(3, 0x1E8, 100);
  mz_model_seq_set(3, 0x1D8, SEQ_SHORT_EXPORT_TIMEOUT);
  seq_step(3, MASTER, 0, 0, 0, &events);
  seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_far_answered(3, &next, &events);
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  check("ERLE check passes with SEQ_ERLE_MIN 0", next, ST_DUPLEX_TRAIN);
  seq_run_answered(3, MASTER, ST_DUPLEX_TRAIN, SEQ_SHORT_SEG5, 20000, &next, &events);
  check("MSE check fails above SEQ_MSE_MAX", next, ST_FAIL);
  check("cause 3", (mz_model_seq_status(3) >> 8) & 7, 3);

  mz_model_pair_reset(3);
  seq_step(3, MASTER, 0, 0, 0, &events);
  seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_far_answered(3, &next, &events);
  seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_run_answered(3, MASTER, ST_DUPLEX_TRAIN, SEQ_SHORT_SEG5, 0, &next, &events);
  check("MSE check passes at zero error", next, ST_DFE_EXPORT);
  mz_model_seq_symbol(3, MASTER, 0, 0, -1, 0, 0, 0, 0, 0, 0, 1, 1, 0, 1, 0,
                      &next, &events);
  check("SWITCHOVER on HOLD_FAR, FAR_ACK and ACK_SENT", next, ST_SWITCHOVER);
  frames = 1 + seq_run(3, MASTER, ST_SWITCHOVER, 0, 100, &next, &events);
  check("export timeout counts DFE_EXPORT and SWITCHOVER", frames, 7);
  check("export timeout fails", next, ST_FAIL);
  check("cause 4", (mz_model_seq_status(3) >> 8) & 7, 4);

  /* Manual states: forced state, no transitions, guard kept, segment 0 */
  mz_model_pair_reset(2);
  mz_model_seq_symbol(2, MASTER, 0, 1, ST_ECHO_TRAIN, 0, 0, 0, 0, 0, 0, 0, 0,
                      0, 0, 0, &next, &events);
  check("manual commit forces the state", next, ST_ECHO_TRAIN);
  check("segment 0 in manual mode", mz_model_seq_status(2) & 0xF, 0);
  check("guard in manual ECHO_TRAIN", mz_model_seq_guard(2), 1);
  for (frames = 0; frames < 50; frames++) {
    mz_model_seq_symbol(2, MASTER, 1, 1, -1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                        &next, &events);
  }
  check("manual ECHO_TRAIN holds past its segment length", next, ST_ECHO_TRAIN);
  check("SEQ_COUNT runs in manual mode", mz_model_seq_count(2), 50);
  check("guard ends after SEQ_GUARD symbols", mz_model_seq_guard(2), 0);
  mz_model_seq_symbol(2, MASTER, 1, 1, ST_DATA, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0,
                      1, &next, &events);
  for (frames = 0; frames < 10; frames++) {
    mz_model_seq_symbol(2, MASTER, 1, 1, -1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1,
                        &next, &events);
  }
  check("no loss detection in manual DATA", next, ST_DATA);
  mz_model_seq_symbol(2, MASTER, 1, 0, -1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1,
                      &next, &events);
  check("segment 7 once MANUAL clears in DATA", mz_model_seq_status(2) & 0xF, 7);
  frames = seq_run(2, MASTER, ST_DATA, 0, 100, &next, &events);
  check("loss count of manual DATA acts once MANUAL clears", frames, 1);
  check("loss at the hand-over returns to SILENCE", next, ST_SILENCE);

  /* Hand-over in ECHO_TRAIN takes the master's later segment */
  mz_model_pair_reset(3);
  seq_short_segments(3);
  mz_model_seq_symbol(3, MASTER, 0, 1, ST_ECHO_TRAIN, 0, 0, 0, 0, 0, 0, 0, 0,
                      0, 0, 0, &next, &events);
  check("guard of the forced ECHO_TRAIN", mz_model_seq_guard(3), 1);
  mz_model_seq_set(3, 0x1D4, 0);
  check("guard kept after a commit of SEQ_GUARD at the boundary", mz_model_seq_guard(3), 1);
  mz_model_seq_symbol(3, MASTER, 1, 0, -1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      &next, &events);
  check("new SEQ_GUARD from the next frame", mz_model_seq_guard(3), 0);
  check("segment 4 once MANUAL clears in the master's ECHO_TRAIN",
        mz_model_seq_status(3) & 0xF, 4);
  frames = seq_run(3, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  check("segment 4 ends by SEQ_COUNT from the forced entry", frames, 5);
  check("segment 4 goes on to DUPLEX_TRAIN", next, ST_DUPLEX_TRAIN);

  mz_model_pair_reset(3);
  seq_short_segments(3);
  mz_model_seq_symbol(3, SLAVE, 0, 1, ST_FAR_TRAIN, 0, 0, 0, 0, 0, 0, 0, 0,
                      0, 0, 0, &next, &events);
  mz_model_seq_symbol(3, SLAVE, 1, 0, -1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      &next, &events);
  check("segment 4 once MANUAL clears in the slave's FAR_TRAIN",
        mz_model_seq_status(3) & 0xF, 4);
  seq_run_answered(3, SLAVE, ST_FAR_TRAIN, 5, 0, &next, &events);
  check("slave's segment 4 goes on to DUPLEX_TRAIN", next, ST_DUPLEX_TRAIN);

  /* A master stopped in SILENCE keeps its quiet count, which a loud symbol restarts */
  mz_model_pair_reset(3);
  seq_short_segments(3);
  seq_step(3, MASTER, 0, 0, 0, &events);
  mz_model_seq_set(3, 0x02C, 0);
  for (frames = 0; frames < 45; frames++) next = seq_step(3, MASTER, 0, 0, 0, &events);
  check("stopped master stays in SILENCE past 2 x SEQ_QUIET", next, ST_SILENCE);
  check("stopped master past its silence timeout", mz_model_seq_count(3) >= 40, 1);
  mz_model_seq_set(3, 0x02C, 1);
  check("no ONSET_WAIT on a master", (mz_model_seq_status(3) >> 4) & 1, 0);
  next = seq_step(3, MASTER, 0, SEQ_LOUD, 0, &events);
  check("loud symbol at the restart keeps the master in SILENCE", next, ST_SILENCE);
  frames = seq_run(3, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("master needs 2 x SEQ_QUIET again after the restart", frames, 6);
  check("figure reached while stopped spares the timeout", next, ST_ECHO_TRAIN);

  /* A stopped slave arms, and ONSET_WAIT shows it only while the sequencer runs */
  mz_model_pair_reset(2);
  seq_short_segments(2);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  mz_model_seq_set(2, 0x02C, 0);
  for (frames = 0; frames < 3; frames++) seq_step(2, SLAVE, 0, 0, 0, &events);
  check("no ONSET_WAIT while ENABLE is clear", (mz_model_seq_status(2) >> 4) & 1, 0);
  mz_model_seq_set(2, 0x02C, 1);
  check("ONSET_WAIT once the stopped slave runs", (mz_model_seq_status(2) >> 4) & 1, 1);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("onset on the first loud symbol after the restart", next, ST_FAR_TRAIN);

  mz_model_pair_reset(2);
  seq_short_segments(2);
  seq_step(2, SLAVE, 0, 0, 0, &events);
  mz_model_seq_symbol(2, SLAVE, 0, 1, ST_SILENCE, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      &next, &events);
  for (frames = 0; frames < 3; frames++) {
    mz_model_seq_symbol(2, SLAVE, 1, 1, -1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                        &next, &events);
  }
  check("no ONSET_WAIT in manual SILENCE", (mz_model_seq_status(2) >> 4) & 1, 0);
  mz_model_seq_symbol(2, SLAVE, 1, 0, -1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      &next, &events);
  check("ONSET_WAIT once MANUAL clears", (mz_model_seq_status(2) >> 4) & 1, 1);
  check("segment 1 once MANUAL clears in SILENCE", mz_model_seq_status(2) & 0xF, 1);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("onset after the manual SILENCE", next, ST_FAR_TRAIN);

  /* Growth monitor: zero in the first data frame, then the growth given */
  mz_model_pair_reset(2);
  mz_model_seq_symbol(2, MASTER, 0, 1, ST_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      0, &next, &events);
  check("growth zero in the first data frame", growth_step(2, -1, 1, 4000, 1, 0), 0);
  check("growth of symbol 0 in the second data frame", growth_step(2, -1, 1, 4000, 1, 0),
        (4000 << 8) >> 10);
  check("growth holds outside data mode", growth_step(2, -1, 1, 8000, 0, 0),
        (4000 << 8) >> 10);
}

/* One symbol of a pair in DATA or DFE_EXPORT, with the mode of the frame and the next one */
static int seq_held(int pair, int manual, int manual_next, int forced, int res0,
                    int *events) {
  int next;
  mz_model_seq_symbol(pair, MASTER, manual, manual_next, forced, 0, res0, 0, 0, 0, 1, 0,
                      0, 0, 0, 1, &next, events);
  return next;
}

static int seq_energy(int pair) { return (mz_model_seq_status(pair) >> 5) & 1; }

/* Quiet symbols of a stopped pair, returning the state after the last one */
static int seq_quiet_stopped(int pair, int manual, int symbols, int *all_events) {
  int next = ST_IDLE;
  int events;
  int i;
  *all_events = 0;
  for (i = 0; i < symbols; i++) {
    next = seq_held(pair, manual, manual, -1, 0, &events);
    *all_events |= events;
  }
  return next;
}

/* A pair put in DATA through MODE.MANUAL and left there with ENABLE clear, loss count 0 */
static void seq_stopped_data(int pair) {
  int events;

  mz_model_pair_reset(pair);
  seq_short_segments(pair);
  mz_model_seq_set(pair, 0x02C, 0);
  seq_held(pair, 0, 1, ST_DATA, 0, &events);
  seq_held(pair, 1, 0, -1, seq_answer_res(pair), &events);
  check("last manual DATA symbol has energy", seq_energy(pair), 1);
}

/* A pair put in DFE_EXPORT through MODE.MANUAL and left there with ENABLE clear */
static void seq_stopped_export(int pair) {
  int events;

  mz_model_pair_reset(pair);
  seq_short_segments(pair);
  mz_model_seq_set(pair, 0x1D8, SEQ_SHORT_EXPORT_TIMEOUT);
  mz_model_seq_set(pair, 0x02C, 0);
  seq_held(pair, 0, 1, ST_DFE_EXPORT, 0, &events);
  seq_held(pair, 1, 0, -1, 0, &events);
}

static void test_sequencer_stopped(void) {
  int next;
  int events;
  int frames;

  group("loss count while ENABLE is clear");
  mz_model_init(4);
  seq_stopped_data(1);
  next = seq_quiet_stopped(1, 0, 10, &events);
  check("stopped pair stays in DATA past SEQ_LOS_COUNT", next, ST_DATA);
  check("no loss raised while stopped", events, 0);
  check("segment 7 while stopped in DATA", mz_model_seq_status(1) & 0xF, 7);
  mz_model_seq_set(1, 0x02C, 1);
  next = seq_held(1, 0, 0, -1, 0, &events);
  check("loss counted while stopped acts at the first boundary", next, ST_SILENCE);
  check("loss event at that boundary", events, MZ_MODEL_SEQ_SIGNAL_LOST);
  check("segment 1 after the loss", mz_model_seq_status(1) & 0xF, 1);

  group("loss count restarted while ENABLE is clear");
  seq_stopped_data(2);
  seq_quiet_stopped(2, 0, 10, &events);
  seq_held(2, 0, 0, -1, seq_answer_res(2), &events);
  check("stopped symbol with energy", seq_energy(2), 1);
  next = seq_quiet_stopped(2, 0, 1, &events);
  check("restarted pair stays in DATA", next, ST_DATA);
  check("restart raises nothing", events, 0);
  mz_model_seq_set(2, 0x02C, 1);
  frames = seq_run(2, MASTER, ST_DATA, 0, 100, &next, &events);
  check("restarted count reaches SEQ_LOS_COUNT after 3 running symbols", frames, 3);
  check("restarted count then returns to SILENCE", next, ST_SILENCE);
  check("loss event once the count reaches SEQ_LOS_COUNT", events, MZ_MODEL_SEQ_SIGNAL_LOST);

  group("loss count includes the first running symbol");
  seq_stopped_data(3);
  seq_quiet_stopped(3, 0, 10, &events);
  mz_model_seq_set(3, 0x02C, 1);
  next = seq_held(3, 0, 0, -1, seq_answer_res(3), &events);
  check("first running symbol has energy", seq_energy(3), 1);
  check("energy in the first running symbol keeps DATA", next, ST_DATA);
  frames = seq_run(3, MASTER, ST_DATA, 0, 100, &next, &events);
  check("then SEQ_LOS_COUNT quiet symbols", frames, 4);
  check("then SILENCE", next, ST_SILENCE);

  group("loss count restarted in manual DATA");
  mz_model_pair_reset(0);
  seq_short_segments(0);
  seq_held(0, 0, 1, ST_DATA, 0, &events);
  next = seq_quiet_stopped(0, 1, 10, &events);
  check("manual DATA past SEQ_LOS_COUNT", next, ST_DATA);
  check("no loss raised in manual DATA", events, 0);
  seq_held(0, 1, 0, -1, seq_answer_res(0), &events);
  check("last manual symbol has energy", seq_energy(0), 1);
  frames = seq_run(0, MASTER, ST_DATA, 0, 100, &next, &events);
  check("count from the last manual symbol with energy", frames, 4);
  check("manual DATA handed over then returns to SILENCE", next, ST_SILENCE);

  group("export count while ENABLE is clear");
  seq_stopped_export(1);
  next = seq_quiet_stopped(1, 0, 2, &events);
  check("stopped DFE_EXPORT holds", next, ST_DFE_EXPORT);
  check("segment 6 while stopped in DFE_EXPORT", mz_model_seq_status(1) & 0xF, 6);
  mz_model_seq_set(1, 0x02C, 1);
  frames = seq_run(1, MASTER, ST_DFE_EXPORT, 0, 100, &next, &events);
  check("export timeout counts the stopped frames", frames, 4);
  check("export timeout after the restart fails", next, ST_FAIL);
  check("cause 4 after the restart", (mz_model_seq_status(1) >> 8) & 7, 4);

  seq_stopped_export(1);
  next = seq_quiet_stopped(1, 0, 20, &events);
  check("stopped DFE_EXPORT holds past SEQ_EXPORT_TIMEOUT", next, ST_DFE_EXPORT);
  check("no failure while stopped", events, 0);
  mz_model_seq_set(1, 0x02C, 1);
  next = seq_held(1, 0, 0, -1, 0, &events);
  check("timeout passed while stopped fails at the first boundary", next, ST_FAIL);
  check("FAIL event at that boundary", events, MZ_MODEL_SEQ_FAIL);
}

/* EXPORT_STATUS flags as the sequencer takes them */
#define SEQ_HOLD_FAR 1
#define SEQ_FAR_ACK 2
#define SEQ_FAR_MARKER 4

/* One quiet symbol of a master with the export flags, ACK_SENT and the data conditions */
static int seq_export_step(int pair, int flags, int ack_sent, int rx_data, int tx_data,
                           int *events) {
  int next;
  mz_model_seq_symbol(pair, MASTER, 0, 0, -1, 0, 0, 0, 0, 0, rx_data, flags & 1,
                      (flags >> 1) & 1, (flags >> 2) & 1, ack_sent, tx_data, &next, events);
  return next;
}

/* Symbols of DFE_EXPORT with HOLD_FAR and ACK_SENT but no acknowledge, returning the events */
static int seq_export_waits(int pair, int symbols) {
  int all_events = 0;
  int events;
  int next = ST_DFE_EXPORT;
  int i;
  for (i = 0; i < symbols; i++) {
    next = seq_export_step(pair, SEQ_HOLD_FAR, 1, 0, 0, &events);
    all_events |= events;
  }
  check("DFE_EXPORT waits without FAR_ACK or FAR_MARKER", next, ST_DFE_EXPORT);
  return all_events;
}

/* A master taken into DFE_EXPORT by the sequencer, export count 0 */
static void seq_running_export(int pair) {
  int next;
  int events;

  mz_model_pair_reset(pair);
  seq_short_segments(pair);
  mz_model_seq_set(pair, 0x1E4, 0);
  mz_model_seq_set(pair, 0x1D8, SEQ_SHORT_EXPORT_TIMEOUT);
  seq_step(pair, MASTER, 0, 0, 0, &events);
  seq_run(pair, MASTER, ST_SILENCE, 0, 100, &next, &events);
  seq_run(pair, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_far_answered(pair, &next, &events);
  seq_run(pair, MASTER, ST_ECHO_TRAIN, 0, 100, &next, &events);
  seq_run_answered(pair, MASTER, ST_DUPLEX_TRAIN, SEQ_SHORT_SEG5, 0, &next, &events);
  check("sequencer enters DFE_EXPORT", next, ST_DFE_EXPORT);
  check("export bank loaded at the entry", events, MZ_MODEL_SEQ_EXPORT_ENTRY);
}

/* A running master moved to SWITCHOVER by the export condition of the given export count */
static void seq_switchover_at(int pair, int count) {
  int next;
  int events;

  seq_running_export(pair);
  seq_export_waits(pair, count);
  next = seq_export_step(pair, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 0, &events);
  check("condition before the timeout moves to SWITCHOVER", next, ST_SWITCHOVER);
  check("precoder load at the move", events, MZ_MODEL_SEQ_SWITCH_ENTRY);
  check("segment 7 in SWITCHOVER", mz_model_seq_status(pair) & 0xF, 7);
}

/* A pair that has just entered SILENCE with the given SEQ_QUIET and SEQ_SILENCE_TIMEOUT 40 */
static void seq_silence_start(int pair, int role, int quiet) {
  int events;

  mz_model_pair_reset(pair);
  seq_short_segments(pair);
  mz_model_seq_set(pair, 0x1C0, quiet);
  seq_step(pair, role, 0, 0, 0, &events);
}

/* Quiet SILENCE frames with ENABLE clear, then ENABLE set again */
static void seq_stop_in_silence(int pair, int role, int symbols) {
  int all_events = 0;
  int events;
  int i;

  mz_model_seq_set(pair, 0x02C, 0);
  for (i = 0; i < symbols; i++) {
    seq_step(pair, role, 0, 0, 0, &events);
    all_events |= events;
  }
  check("stopped pair stays in SILENCE", mz_model_seq_state(pair), ST_SILENCE);
  check("nothing raised while stopped in SILENCE", all_events, 0);
  check("SEQ_COUNT past SEQ_SILENCE_TIMEOUT while stopped", mz_model_seq_count(pair), symbols);
  mz_model_seq_set(pair, 0x02C, 1);
}

static void test_sequencer_timeouts(void) {
  int next;
  int events;
  int frames;

  group("export timeout at the boundary of the export condition");
  mz_model_init(4);
  seq_running_export(0);
  check("no event while DFE_EXPORT waits", seq_export_waits(0, SEQ_SHORT_EXPORT_TIMEOUT - 1), 0);
  check("frame of export count SEQ_EXPORT_TIMEOUT - 1", mz_model_seq_count(0),
        SEQ_SHORT_EXPORT_TIMEOUT - 1);
  next = seq_export_step(0, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 0, &events);
  check("condition met at the timeout boundary fails", next, ST_FAIL);
  check("FAIL event without a precoder or export bank load", events, MZ_MODEL_SEQ_FAIL);
  check("cause 4 at the condition's boundary", (mz_model_seq_status(0) >> 8) & 7, 4);
  check("segment 0 in FAIL", mz_model_seq_status(0) & 0xF, 0);
  next = seq_export_step(0, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 0, &events);
  check("no SWITCHOVER one boundary later", next, ST_FAIL);
  check("no event one boundary later", events, 0);

  group("export timeout passed while ENABLE is clear");
  seq_stopped_export(1);
  seq_quiet_stopped(1, 0, 4, &events);
  for (frames = 0; frames < 4; frames++) {
    next = seq_export_step(1, SEQ_HOLD_FAR | SEQ_FAR_MARKER, 1, 0, 0, &events);
    check("no SWITCHOVER while stopped", next, ST_DFE_EXPORT);
    check("no event while stopped", events, 0);
  }
  check("export count past SEQ_EXPORT_TIMEOUT while stopped", mz_model_seq_count(1), 9);
  mz_model_seq_set(1, 0x02C, 1);
  next = seq_export_step(1, SEQ_HOLD_FAR | SEQ_FAR_MARKER, 1, 0, 0, &events);
  check("condition at the first running boundary fails", next, ST_FAIL);
  check("FAIL event alone at the first running boundary", events, MZ_MODEL_SEQ_FAIL);
  check("cause 4 at the first running boundary", (mz_model_seq_status(1) >> 8) & 7, 4);

  seq_running_export(2);
  mz_model_seq_set(2, 0x02C, 0);
  seq_export_waits(2, SEQ_SHORT_EXPORT_TIMEOUT + 3);
  next = seq_export_step(2, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 0, &events);
  check("stopped sequencer keeps DFE_EXPORT on the condition", next, ST_DFE_EXPORT);
  mz_model_seq_set(2, 0x02C, 1);
  next = seq_export_step(2, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 0, &events);
  check("stop of a sequencer's DFE_EXPORT fails at the first running boundary", next, ST_FAIL);
  check("FAIL event alone after the stop", events, MZ_MODEL_SEQ_FAIL);
  check("cause 4 after the stop", (mz_model_seq_status(2) >> 8) & 7, 4);

  group("export timeout passed in manual DFE_EXPORT");
  mz_model_pair_reset(3);
  seq_short_segments(3);
  mz_model_seq_set(3, 0x1D8, SEQ_SHORT_EXPORT_TIMEOUT);
  next = seq_held(3, 0, 1, ST_DFE_EXPORT, 0, &events);
  check("commit of DFE_EXPORT wins over the move out of IDLE", next, ST_DFE_EXPORT);
  check("no entry load at the commit", events, 0);
  next = seq_quiet_stopped(3, 1, 10, &events);
  check("manual DFE_EXPORT holds past SEQ_EXPORT_TIMEOUT", next, ST_DFE_EXPORT);
  check("no event in manual DFE_EXPORT", events, 0);
  seq_held(3, 1, 0, -1, 0, &events);
  check("export count of the manual frames", mz_model_seq_count(3), 11);
  next = seq_export_step(3, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 0, &events);
  check("condition once MANUAL clears fails", next, ST_FAIL);
  check("FAIL event alone once MANUAL clears", events, MZ_MODEL_SEQ_FAIL);
  check("cause 4 once MANUAL clears", (mz_model_seq_status(3) >> 8) & 7, 4);

  group("switch-over before the export timeout and DATA at it");
  seq_switchover_at(0, SEQ_SHORT_EXPORT_TIMEOUT - 2);
  next = seq_export_step(0, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 1, 1, &events);
  check("DATA at the timeout boundary", next, ST_DATA);
  check("no event at the move to DATA", events, 0);
  check("no cause in DATA", (mz_model_seq_status(0) >> 8) & 7, 0);
  check("segment 7 in DATA", mz_model_seq_status(0) & 0xF, 7);

  seq_switchover_at(1, SEQ_SHORT_EXPORT_TIMEOUT - 2);
  next = seq_export_step(1, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 0, 1, &events);
  check("DATA symbols sent without data mode fail at the timeout", next, ST_FAIL);
  check("FAIL event in SWITCHOVER", events, MZ_MODEL_SEQ_FAIL);
  check("cause 4 in SWITCHOVER", (mz_model_seq_status(1) >> 8) & 7, 4);

  group("DATA after an export timeout passed while ENABLE is clear");
  seq_switchover_at(2, 1);
  mz_model_seq_set(2, 0x02C, 0);
  for (frames = 0; frames < 6; frames++) {
    next = seq_export_step(2, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 1, 1, &events);
  }
  check("stopped SWITCHOVER holds with the DATA condition", next, ST_SWITCHOVER);
  check("SEQ_COUNT of the stopped SWITCHOVER", mz_model_seq_count(2), 6);
  mz_model_seq_set(2, 0x02C, 1);
  next = seq_export_step(2, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 1, 1, &events);
  check("DATA at the first running boundary", next, ST_DATA);
  check("no event at the move to DATA after the stop", events, 0);
  check("no cause after the stop", (mz_model_seq_status(2) >> 8) & 7, 0);

  seq_switchover_at(3, 1);
  mz_model_seq_set(3, 0x02C, 0);
  for (frames = 0; frames < 6; frames++) {
    seq_export_step(3, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 1, 1, &events);
  }
  mz_model_seq_set(3, 0x02C, 1);
  next = seq_export_step(3, SEQ_HOLD_FAR | SEQ_FAR_ACK, 1, 1, 0, &events);
  check("data mode without DATA symbols fails at the first running boundary", next, ST_FAIL);
  check("cause 4 without DATA symbols", (mz_model_seq_status(3) >> 8) & 7, 4);

  group("silence timeout at the boundary that completes the quiet count");
  seq_silence_start(0, MASTER, 20);
  frames = seq_run(0, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("master reaches 2 x SEQ_QUIET in the frame of SEQ_COUNT 39", frames, 40);
  check("master moves to ECHO_TRAIN at the timeout boundary", next, ST_ECHO_TRAIN);
  check("no FAIL event for the master", events, 0);
  check("no cause for the master", (mz_model_seq_status(0) >> 8) & 7, 0);

  seq_silence_start(1, MASTER, 20);
  seq_step(1, MASTER, 0, seq_answer_res(1), 0, &events);
  check("loud first SILENCE symbol", seq_energy(1), 1);
  frames = seq_run(1, MASTER, ST_SILENCE, 0, 100, &next, &events);
  check("master one quiet symbol short", frames, 39);
  check("master one symbol short fails", next, ST_FAIL);
  check("FAIL event one symbol short", events, MZ_MODEL_SEQ_FAIL);
  check("cause 1 one symbol short", (mz_model_seq_status(1) >> 8) & 7, 1);

  seq_silence_start(2, SLAVE, 40);
  for (frames = 0; frames < 40; frames++) next = seq_step(2, SLAVE, 0, 0, 0, &events);
  check("slave arms at the timeout boundary", next, ST_SILENCE);
  check("no FAIL event for the slave", events, 0);
  check("slave ONSET_WAIT at the timeout boundary", (mz_model_seq_status(2) >> 4) & 1, 1);
  check("slave past SEQ_SILENCE_TIMEOUT", mz_model_seq_count(2), 40);
  next = seq_step(2, SLAVE, 0, 0, 0, &events);
  check("armed slave waits past the timeout", next, ST_SILENCE);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("onset after the timeout", next, ST_FAR_TRAIN);

  seq_silence_start(3, SLAVE, 41);
  frames = seq_run(3, SLAVE, ST_SILENCE, 0, 100, &next, &events);
  check("slave one quiet symbol short", frames, 40);
  check("slave one symbol short fails", next, ST_FAIL);
  check("cause 1 for the slave", (mz_model_seq_status(3) >> 8) & 7, 1);

  group("silence timeout passed while ENABLE is clear");
  seq_silence_start(0, MASTER, 25);
  seq_stop_in_silence(0, MASTER, 49);
  next = seq_step(0, MASTER, 0, 0, 0, &events);
  check("master reaches 2 x SEQ_QUIET at the first running boundary", next, ST_ECHO_TRAIN);
  check("no FAIL event at the master's restart", events, 0);

  seq_silence_start(1, MASTER, 25);
  seq_stop_in_silence(1, MASTER, 48);
  next = seq_step(1, MASTER, 0, 0, 0, &events);
  check("master short of 2 x SEQ_QUIET fails at the first running boundary", next, ST_FAIL);
  check("FAIL event at the master's restart", events, MZ_MODEL_SEQ_FAIL);
  check("cause 1 at the master's restart", (mz_model_seq_status(1) >> 8) & 7, 1);

  seq_silence_start(2, SLAVE, 50);
  seq_stop_in_silence(2, SLAVE, 49);
  next = seq_step(2, SLAVE, 0, 0, 0, &events);
  check("slave arms at the first running boundary", next, ST_SILENCE);
  check("no FAIL event at the slave's restart", events, 0);
  check("ONSET_WAIT at the slave's restart", (mz_model_seq_status(2) >> 4) & 1, 1);
  next = seq_step(2, SLAVE, 0, SEQ_LOUD, 0, &events);
  check("onset after the slave's restart", next, ST_FAR_TRAIN);

  seq_silence_start(3, SLAVE, 50);
  seq_stop_in_silence(3, SLAVE, 48);
  next = seq_step(3, SLAVE, 0, 0, 0, &events);
  check("slave short of SEQ_QUIET fails at the first running boundary", next, ST_FAIL);
  check("cause 1 at the slave's restart", (mz_model_seq_status(3) >> 8) & 7, 1);
}

/* Three DATA frames of growth 4000: the first clears, then 1000 and
   1000 + (1023000 >> 10) = 1999 */
static int growth_leave_data(int pair, int state) {
  int next;
  int events;

  mz_model_pair_reset(pair);
  mz_model_seq_symbol(pair, MASTER, 0, 1, ST_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                      &next, &events);
  growth_step(pair, -1, 1, 4000, 1, 0);
  growth_step(pair, -1, 1, 4000, 1, 0);
  return growth_step(pair, state, 1, 4000, 1, 0);
}

static void test_growth_marker(void) {
  group("growth monitor around the far end's marker");
  mz_model_init(4);

  /* Hold in DFE_EXPORT, clear at the marker */
  check("average built in DATA", growth_leave_data(3, ST_DFE_EXPORT), 1999);
  check("average holds on the entry to DFE_EXPORT", growth_step(3, -1, 1, 8000, 0, 0), 1999);
  check("average holds before the marker", growth_step(3, -1, 1, 8000, 0, 0), 1999);
  check("DFE_EXPORT in the marker's frame", mz_model_seq_state(3), ST_DFE_EXPORT);
  check("average cleared in the marker's frame", growth_step(3, -1, 1, 8000, 0, 1), 0);
  check("average zero in the frame after the marker", growth_step(3, -1, 0, 0, 1, 1), 0);
  check("growth of DATA symbol 0 taken from zero", growth_step(3, -1, 1, 3000, 1, 1),
        (3000 << 8) >> 10);

  /* Repeat in SWITCHOVER */
  growth_leave_data(3, ST_DFE_EXPORT);
  growth_step(3, ST_SWITCHOVER, 0, 0, 0, 0);
  check("SWITCHOVER forced before the marker", mz_model_seq_state(3), ST_SWITCHOVER);
  check("average holds in SWITCHOVER", growth_step(3, -1, 1, 8000, 0, 0), 1999);
  check("average cleared in the marker's frame in SWITCHOVER",
        growth_step(3, -1, 1, 8000, 0, 1), 0);
  check("average zero after the marker in SWITCHOVER", growth_step(3, -1, 0, 0, 1, 1), 0);
  check("growth of DATA symbol 0 in SWITCHOVER", growth_step(3, -1, 1, 3000, 1, 1),
        (3000 << 8) >> 10);

  /* Keep the average on a stale FAR_MARKER */
  growth_leave_data(3, ST_SILENCE);
  check("average holds with FAR_MARKER in SILENCE", growth_step(3, -1, 1, 8000, 0, 1), 1999);
}

/* Receiver equalizer, timing loop and decision unit */

#define RX_HALF 16384
#define FFE_REF_ONE 0x040000
#define SAMPLE_SCALE 16
#define SYNC_WORD 0x1ACFFC1Du
#define COEF_START 40
#define CRC_END 1079

typedef struct {
  int z;
  int y;
  int a;
  int e;
  int xf0;
  int xf1;
  unsigned theta;
  int integ;
  int rx_data;
} rxd_out;

static int abs_diff(int a, int b) { return a > b ? a - b : b - a; }

static rxd_out decide(int pair, int ffe_on, int snap_ffe, int snap_dfe,
                      int bits) {
  rxd_out d;
  int theta;

  mz_model_rxd_symbol(pair, ffe_on, snap_ffe, snap_dfe, bits, &d.z, &d.y,
                      &d.a, &d.e, &d.xf0, &d.xf1, &theta, &d.integ,
                      &d.rx_data);
  d.theta = (unsigned)theta;
  return d;
}

/* Far pair transmits only, near pair transmits, receives and decides */
typedef struct {
  int far;
  int near;
  int near_state;
  int far_x_last;
  int postcursor_quarters;
  int ffe_on;
  int guard;
  int bits;
  int payload;
  rx_out rx;
  rxd_out d;
} link;

static void link_start(link *l, int far_role) {
  mz_model_init(4);
  memset(l, 0, sizeof(*l));
  l->far = 1;
  l->near = 0;
  l->near_state = ST_IDLE;
  l->bits = 4;
  mz_model_set_role(l->far, far_role);
  mz_model_set_role(l->near, far_role == MASTER ? SLAVE : MASTER);
  mz_model_rxd_enable(l->near, 1);
  mz_model_rxd_set_ffe(l->near, 0, FFE_REF_ONE, 10);
  mz_model_rx_set_dc_shift(l->near, 24);
  mz_model_ec_set_freeze(l->near, 1);
}

/*
 * Symbol n: the far transmitter forms x(n) in far_tx_state, the near pair is
 * in near_state in frame n. The far symbol reaches d_0(n) at 16 times its
 * Q0.11 value plus the postcursor, so z(n) is that sample with the
 * reference tap 0 at 1.0.
 */
static void link_step(link *l, int far_tx_state, int near_state, int ack) {
  symbol_out far = send(l->far, far_tx_state, l->bits, ack, 1, l->payload, 0);
  int d0 = SAMPLE_SCALE * far.x +
           SAMPLE_SCALE * l->postcursor_quarters * l->far_x_last / 4;

  send(l->near, l->near_state, l->bits, 0, 0, 0, 0);
  l->near_state = near_state;
  l->rx = receive(l->near, near_state, 0, d0, 1, 0, l->guard, 0);
  l->d = decide(l->near, l->ffe_on, 0, 0, l->bits);
  l->far_x_last = far.x;
}

static void test_rx_slicers(void) {
  static const int cases[][4] = {
      /* bits, y, a, e */
      {3, 0, 2048, -2048},
      {3, -1, -2048, 2047},
      {3, 4095, 2048, 2047},
      {3, 4096, 6144, -2048},
      {3, -4096, -2048, -2048},
      {3, -4097, -6144, 2047},
      {3, 524287, 522240, 2047},
      {3, -524288, -522240, -2048},
      {4, 2048, 3072, -1024},
      {5, -1024, -512, -512},
      {5, -512, -512, 0},
      {6, 2560, 2816, -256},
      {6, 2559, 2304, 255},
  };
  link l;
  unsigned i;
  int n;
  char name[96];

  group("data-mode slicer on and beside the boundaries of 2h");
  for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int a = mz_model_rx_tentative(cases[i][1], cases[i][0]);
    sprintf(name, "a for y = %d at %d bits", cases[i][1], cases[i][0]);
    check(name, a, cases[i][2]);
    sprintf(name, "e for y = %d at %d bits", cases[i][1], cases[i][0]);
    check(name, cases[i][1] - a, cases[i][3]);
  }

  /* The same boundary through the whole chain in manual DATA */
  link_start(&l, MASTER);
  l.bits = 3;
  for (n = 0; n < 3; n++) {
    static const int samples[3] = {4096, 0, -4096};
    send(l.near, n == 0 ? ST_IDLE : ST_DATA, 3, 0, 0, 0, 0);
    l.rx = receive(l.near, ST_DATA, 0, samples[n], 1, 0, 0, 0);
    l.d = decide(l.near, 0, 0, 0, 3);
    sprintf(name, "identity equalizer passes sample %d", samples[n]);
    check(name, l.d.z, samples[n]);
    sprintf(name, "chain slices y = %d", samples[n]);
    check(name, l.d.a, samples[n] + 2048);
    check("chain gives e = -h on the boundary", l.d.e, -2048);
    check("manual DATA is data mode", l.d.rx_data, 1);
    check("receive DATA symbol index", mz_model_rxd_data_index(l.near), n);
  }

  /* A data-mode decision above +0.5 enters the history as +0.5 */
  link_start(&l, MASTER);
  mz_model_rxd_write_dfe(l.near, 1, 1000 * 128);
  send(l.near, ST_IDLE, 3, 0, 0, 0, 0);
  l.rx = receive(l.near, ST_DATA, 0, 4096, 1, 0, 0, 0);
  l.d = decide(l.near, 0, 0, 0, 3);
  check("tentative decision of y = 4096 at 3 bits", l.d.a, 6144);
  send(l.near, ST_DATA, 3, 0, 0, 0, 0);
  l.rx = receive(l.near, ST_SILENCE, 0, 0, 1, 0, 0, 0);
  l.d = decide(l.near, 0, 0, 0, 3);
  check("training mode after DATA", l.d.rx_data, 0);
  check("feedback sum after DATA takes +0.5 for that decision", l.d.y, -1000);
}

static void test_rx_timing(void) {
  static const int kp = 12;
  static const int ki = 4;
  link l;
  unsigned theta = 0;
  int64_t integ = 0;
  int y_last = 0;
  int a_last = 0;
  int bad_m = 0;
  int bad_loop = 0;
  int held = 1;
  int guard_held = 1;
  unsigned theta_before_guard = 0;
  int n;

  group("timing detector and loop");
  check("m of a rising pulse",
        mz_model_rx_detector(RX_HALF, 20000, RX_HALF, 12000),
        (int)(((int64_t)RX_HALF * 20000 - (int64_t)RX_HALF * 12000 + 65536) >>
              17));
  check("m rounds half up", mz_model_rx_detector(1, 65536, 0, 0), 1);
  check("m just below a half", mz_model_rx_detector(1, 65535, 0, 0), 0);
  check("m negative rounding", mz_model_rx_detector(-1, 65536, 0, 0), 0);
  check("m negative beyond a half", mz_model_rx_detector(-1, 65537, 0, 0), -1);
  check("m saturates high",
        mz_model_rx_detector(262143, 262143, -262144, 262143), 32767);
  check("m saturates low",
        mz_model_rx_detector(-262144, 262143, 262143, 262143), -32768);

  /* The loop against its formula on the chain's own y and a; ECHO_TRAIN
     holds, SILENCE clears */
  link_start(&l, MASTER);
  l.postcursor_quarters = 1;
  for (n = 0; n < 600; n++) {
    int state = n < 20 ? ST_ECHO_TRAIN : n < 500 ? ST_FAR_TRAIN : ST_SILENCE;
    int m;

    l.guard = n >= 100 && n < 150;
    link_step(&l, ST_DUPLEX_TRAIN, state, 0);
    m = mz_model_rx_detector(a_last, l.d.y, l.d.a, y_last);
    if (m != mz_model_rxd_detector(l.near)) bad_m++;
    if (state == ST_SILENCE) {
      theta = 0;
      integ = 0;
    } else if (state == ST_FAR_TRAIN && !l.guard) {
      integ += (int64_t)m * (1 << ki);
      if (integ > INT32_MAX) integ = INT32_MAX;
      if (integ < INT32_MIN) integ = INT32_MIN;
      theta += (uint32_t)((int64_t)m * (1 << kp)) + (uint32_t)integ;
    }
    if (state == ST_ECHO_TRAIN && (l.d.theta != 0 || l.d.integ != 0)) held = 0;
    if (n == 99) theta_before_guard = l.d.theta;
    if (n == 149 && l.d.theta != theta_before_guard) guard_held = 0;
    if (l.d.theta != theta || l.d.integ != (int)integ) bad_loop++;
    y_last = l.d.y;
    a_last = l.d.a;
    if (n == 499) check("the loop moved Theta", theta != 0, 1);
  }
  check("detector against the formula", bad_m, 0);
  check("Theta and I against the formula", bad_loop, 0);
  check("ECHO_TRAIN holds the cleared loop", held, 1);
  check("guard symbols hold the loop", guard_held, 1);
  check("SILENCE clears Theta", l.d.theta, 0);

  /* I_EN clear keeps I at zero */
  l.guard = 0;
  mz_model_rxd_set_timing(l.near, 3, 16, 0);
  for (n = 0; n < 50; n++) {
    link_step(&l, ST_DUPLEX_TRAIN, ST_FAR_TRAIN, 0);
    if (l.d.integ != 0) break;
  }
  check("I stays zero with I_EN clear", n, 50);
}

/* Equalizer and feedback updates, the feedback sum and the filtered
   symbols, each against its formula worked out here */
static void test_rx_updates(void) {
  int res0[16];
  int res1[16];
  int dec[65];
  int ffe[32];
  int dfe[64];
  int x_near[16];
  int e_last = 0;
  int g_last = 0;
  int adapt_last = 0;
  int bad_z = 0;
  int bad_y = 0;
  int bad_ffe = 0;
  int bad_dfe = 0;
  int bad_xf = 0;
  int bad_delta = 0;
  int moved_ffe = 0;
  int moved_dfe = 0;
  int n;
  int j;
  int k;

  group("equalizer and feedback LMS, feedback sum, filtered symbols, and e(n)"
        " into the echo model");
  mz_model_init(4);
  memset(res0, 0, sizeof(res0));
  memset(res1, 0, sizeof(res1));
  memset(dec, 0, sizeof(dec));
  memset(ffe, 0, sizeof(ffe));
  memset(dfe, 0, sizeof(dfe));
  memset(x_near, 0, sizeof(x_near));
  mz_model_rxd_enable(0, 1);
  mz_model_rxd_set_ffe(0, 10, FFE_REF_ONE, 4);
  mz_model_rxd_set_dfe(0, 6);
  ffe[10] = FFE_REF_ONE;

  for (n = 0; n < 400; n++) {
    int guard = n % 37 == 5;
    int snap_ffe = n % 53 == 7;
    int snap_dfe = n % 41 == 9;
    int state = n < 3 ? ST_IDLE : ST_DUPLEX_TRAIN;
    int d1 = (int)(lcg_next() % 30000) - 15000;
    int d0 = (int)(lcg_next() % 30000) - 15000;
    symbol_out out = send(0, n < 4 ? ST_IDLE : ST_DUPLEX_TRAIN, 5, 0, 0, 0, 0);
    rx_out r = receive(0, state, d1, d0, 1, 0, guard, 0);
    rxd_out d = decide(0, 1, snap_ffe, snap_dfe, 5);
    int64_t sum = 0;
    int64_t feedback = 0;
    int y;

    /* Deltas of pass n take e(n - 1) with g(n - 1) */
    if (n > 3 && r.delta0 != delta_by_hand(g_last, e_last * 8)) bad_delta++;

    /* Updates with e(n - 1) on u(n - 1) and a(n - 1 - k) */
    if (adapt_last && !snap_ffe) {
      int shift = 15 + 4;
      for (j = 0; j < 32; j++) {
        int u = j % 2 ? res1[j / 2] : res0[j / 2];
        if (j == 10) continue;
        int64_t step = floor_shift(
            (int64_t)e_last * u + ((int64_t)1 << (shift - 1)), shift);
        ffe[j] = (int)clamp(ffe[j] - step, -(1 << 23), (1 << 23) - 1);
      }
    }
    if (adapt_last && !snap_dfe) {
      int64_t step = floor_shift((int64_t)e_last * 32 + 32, 6);
      for (k = 1; k <= 64; k++) {
        dfe[k - 1] = (int)clamp(dfe[k - 1] + (dec[k] == RX_HALF ? step : -step),
                                -(1 << 23), (1 << 23) - 1);
      }
    }

    memmove(&res0[1], &res0[0], 15 * sizeof(int));
    memmove(&res1[1], &res1[0], 15 * sizeof(int));
    res0[0] = r.res0;
    res1[0] = r.res1;
    memmove(&x_near[1], &x_near[0], 15 * sizeof(int));
    x_near[0] = out.x;

    for (j = 0; j < 32; j++) {
      sum += (int64_t)ffe[j] * (j % 2 ? res1[j / 2] : res0[j / 2]);
    }
    if (d.z != clamp(floor_shift(sum + (1 << 20), 21), -(1 << 19),
                     (1 << 19) - 1))
      bad_z++;
    for (k = 1; k <= 64; k++) {
      feedback += dec[k - 1] == RX_HALF ? dfe[k - 1] : -dfe[k - 1];
    }
    y = (int)clamp(d.z - floor_shift(feedback + 64, 7), -(1 << 19),
                   (1 << 19) - 1);
    if (d.y != y || d.a != (y >= 0 ? RX_HALF : -RX_HALF) ||
        d.e != clamp(y - d.a, -32768, 32767))
      bad_y++;

    for (j = 0; j < 32; j++) {
      if (mz_model_rxd_ffe(0, j) != ffe[j]) bad_ffe++;
      if (j != 10 && ffe[j] != 0) moved_ffe = 1;
    }
    for (k = 1; k <= 64; k++) {
      if (mz_model_rxd_dfe(0, k) != dfe[k - 1]) bad_dfe++;
      if (dfe[k - 1] != 0) moved_dfe = 1;
    }
    for (j = 0; j < 2; j++) {
      int64_t xf = 0;
      int i;
      for (i = 0; i < 16; i++) xf += (int64_t)ffe[2 * i + j] * x_near[i];
      xf = clamp(floor_shift(xf + (1 << 17), 18), -32768, 32767);
      if ((j == 0 ? d.xf0 : d.xf1) != xf) bad_xf++;
    }

    memmove(&dec[1], &dec[0], 64 * sizeof(int));
    dec[0] = d.a;
    e_last = d.e;
    g_last = r.g;
    adapt_last = state == ST_DUPLEX_TRAIN && !guard;
  }
  check("z(n) against the equalizer sum", bad_z, 0);
  check("y(n), a(n) and e(n) against the feedback sum and slicer", bad_y, 0);
  check("equalizer taps after each update", bad_ffe, 0);
  check("feedback taps after each update", bad_dfe, 0);
  check("the equalizer adapted", moved_ffe, 1);
  check("the feedback equalizer adapted", moved_dfe, 1);
  check("xf_0(n) and xf_1(n) from the taps that formed z(n)", bad_xf, 0);
  check("decision deltas of pass n + 1 from e(n)", bad_delta, 0);

  /* Window writes, export rounding and the reset */
  mz_model_rxd_write_dfe(0, 1, 0x7FFFFF);
  mz_model_rxd_write_dfe(0, 2, -0x800000);
  mz_model_rxd_write_dfe(0, 3, 127);
  mz_model_rxd_write_dfe(0, 4, 128);
  mz_model_rxd_write_dfe(0, 5, -128);
  mz_model_rxd_write_dfe(0, 6, -129);
  mz_model_rxd_write_dfe(0, 7, 0x1FFFFFF);
  mz_model_rxd_write_ffe(0, 3, 0xFFFFFF);
  check("export of b = 2^23 - 1 saturates", mz_model_rxd_export_tap(0, 1),
        32767);
  check("export of b = -2^23", mz_model_rxd_export_tap(0, 2), -32768);
  check("export of b = 127", mz_model_rxd_export_tap(0, 3), 0);
  check("export of b = 128 rounds up", mz_model_rxd_export_tap(0, 4), 1);
  check("export of b = -128 rounds up", mz_model_rxd_export_tap(0, 5), 0);
  check("export of b = -129", mz_model_rxd_export_tap(0, 6), -1);
  check("DFE write keeps 24 bits", mz_model_rxd_dfe(0, 7), -1);
  check("FFE write keeps 24 bits", mz_model_rxd_ffe(0, 3), -1);
  check("FFE window reads the reference value", mz_model_rxd_ffe(0, 10),
        FFE_REF_ONE);
  mz_model_pair_reset(0);
  check("pair reset clears the equalizer", mz_model_rxd_ffe(0, 3), 0);
  check("pair reset clears the feedback taps", mz_model_rxd_dfe(0, 1), 0);
  check("reference value kept through the reset", mz_model_rxd_ffe(0, 10),
        FFE_REF_ONE);
  check("deframer in SEARCH after the reset", mz_model_rxd_export_status(0), 0);
}

/* Commits of RX_DFE_CTRL.MU_SHIFT while the feedback equalizer adapts. The
   testbench sets mu_b at the frame boundary, after the call of frame n and
   before the call of frame n + 1, whose update with e(n) must still take
   the mu_b of frame n. Each update is checked from the taps before the call. */
static void test_rx_dfe_mu_commit(void) {
  static const int jumps[] = {6, 20, 6, 20, 13, 6, 19, 20, 7, 20, 6, 11};
  int dec[65];
  int before[64];
  int e_last = 0;
  int mu_last = 0;
  int adapt_last = 0;
  int bad = 0;
  int bad_at_commit = 0;
  int telling = 0;
  int moved = 0;
  int n;
  int k;

  group("feedback update with e(n) takes the mu_b of frame n across commits");
  mz_model_init(4);
  memset(dec, 0, sizeof(dec));
  mz_model_rxd_enable(0, 1);
  mz_model_rxd_set_ffe(0, 10, FFE_REF_ONE, 24);

  for (n = 0; n < 240; n++) {
    /* mu_b in force in frame n: a jump every third frame, then a random
       value every frame */
    int mu = n < 120 ? jumps[(n / 3) % 12] : 6 + (int)(lcg_next() % 15);
    int state = n < 3 ? ST_IDLE : ST_DUPLEX_TRAIN;
    int d1 = (int)(lcg_next() % 30000) - 15000;
    int d0 = (int)(lcg_next() % 30000) - 15000;
    rxd_out d;
    int64_t step;
    int wrong = 0;

    mz_model_rxd_set_dfe(0, mu);
    for (k = 1; k <= 64; k++) before[k - 1] = mz_model_rxd_dfe(0, k);
    send(0, n < 4 ? ST_IDLE : ST_DUPLEX_TRAIN, 5, 0, 0, 0, 0);
    receive(0, state, d1, d0, 1, 0, 0, 0);
    d = decide(0, 1, 0, 0, 5);

    if (adapt_last) {
      step = floor_shift((int64_t)e_last * 32 + ((int64_t)1 << (mu_last - 1)),
                         mu_last);
      if (mu != mu_last &&
          step != floor_shift((int64_t)e_last * 32 + ((int64_t)1 << (mu - 1)),
                              mu)) {
        telling++;
      }
      for (k = 1; k <= 64; k++) {
        int want = (int)clamp(before[k - 1] + (dec[k] == RX_HALF ? step : -step),
                              -(1 << 23), (1 << 23) - 1);
        if (mz_model_rxd_dfe(0, k) != want) wrong = 1;
        if (want != 0) moved = 1;
      }
    }
    bad += wrong;
    if (mu != mu_last) bad_at_commit += wrong;

    memmove(&dec[1], &dec[0], 64 * sizeof(int));
    dec[0] = d.a;
    e_last = d.e;
    mu_last = mu;
    adapt_last = state == ST_DUPLEX_TRAIN;
  }
  printf("  %d commits whose two steps differ\n", telling);
  check("commits with a different step for the two values of mu_b",
        telling >= 60, 1);
  check("the feedback equalizer adapted", moved, 1);
  check("updates in frames after a commit take the mu_b of frame n",
        bad_at_commit, 0);
  check("feedback taps after each update", bad, 0);
}

static void test_rx_dfe_converges(void) {
  link l;
  int n;
  int k;
  int worst = 0;
  char name[80];

  group("feedback equalizer converging to a known first postcursor");
  link_start(&l, SLAVE);
  mz_model_rxd_set_dfe(l.near, 6);
  l.postcursor_quarters = 1;

  /* Hold the feedback taps until the equalizer starts */
  for (n = 0; n < 500; n++) link_step(&l, ST_DUPLEX_TRAIN, ST_FAR_TRAIN, 0);
  check("b_1 holds before the equalizer starts", mz_model_rxd_dfe(l.near, 1),
        0);

  /* Start the equalizer with a step that rounds to zero, so that the
     feedback taps alone take the postcursor */
  mz_model_rxd_set_ffe(l.near, 0, FFE_REF_ONE, 24);
  l.ffe_on = 1;
  for (n = 0; n < 4000; n++) link_step(&l, ST_DUPLEX_TRAIN, ST_FAR_TRAIN, 0);

  /* 0.25 is 2^19 in Q2.21 */
  sprintf(name, "b_1 within 2^-12 of 0.25 (b_1 = %d)",
          mz_model_rxd_dfe(l.near, 1));
  check(name, abs_diff(mz_model_rxd_dfe(l.near, 1), 1 << 19) <= 512, 1);
  for (k = 2; k <= 64; k++) {
    int b = abs_diff(mz_model_rxd_dfe(l.near, k), 0);
    if (b > worst) worst = b;
  }
  printf("  b_1 = %d against 524288, largest other tap %d\n",
         mz_model_rxd_dfe(l.near, 1), worst);
  sprintf(name, "b_2 to b_64 within 2^-12 of zero (largest %d)", worst);
  check(name, worst <= 512, 1);
  check("exported b_1 is 0.25 in Q2.13", mz_model_rxd_export_tap(l.near, 1),
        2048);
  check("error small after convergence", abs_diff(l.d.e, 0) <= 64, 1);
}

/* Run the link until the far end's export position reaches a value */
typedef struct {
  int writes;
  int bad_writes;
  int good;
  int bad;
  int rate_loads;
  int marker_symbol;
} deframe_count;

/* Master far end holding random export taps, after 40 DUPLEX_TRAIN symbols */
static void export_link_start(link *l, int *bank, deframe_count *c) {
  int n;
  int k;

  link_start(l, MASTER);
  for (k = 0; k < 64; k++) {
    bank[k] = (int)(lcg_next() & 0xFFFF) - 32768;
    mz_model_write_export(l->far, k + 1, bank[k]);
  }
  for (n = 0; n < 40; n++) link_step(l, ST_DUPLEX_TRAIN, ST_DUPLEX_TRAIN, 0);
  memset(c, 0, sizeof(*c));
  c->marker_symbol = -1;
}

static void deframe_run(link *l, int far_state, int symbols,
                        deframe_count *c, const int *bank) {
  int n;

  for (n = 0; n < symbols; n++) {
    int tap;
    int value;
    int events;
    int pos;

    link_step(l, far_state, ST_DFE_EXPORT, 1);
    pos = mz_model_export_pos(l->far);
    if (mz_model_rxd_pre_wr(l->near, &tap, &value)) {
      c->writes++;
      if (pos != COEF_START + 16 * tap - 1 || value != bank[tap - 1])
        c->bad_writes++;
    }
    events = mz_model_rxd_events(l->near);
    if (events & 1) c->good++;
    if (events & 2) c->bad++;
    if (events & 4) c->rate_loads++;
    if ((events & 3) && pos != CRC_END) c->bad_writes++;
    if (c->marker_symbol < 0 && (mz_model_rxd_export_status(l->near) & 4))
      c->marker_symbol = mz_model_marker_pos(l->far);
  }
}

static void test_rx_deframer(void) {
  static int bank[64];
  link l;
  deframe_count c;
  int status;
  int n;
  int k;
  int ones_run;
  int bad_beats;
  int beats;
  int payload[64];
  int first_index = -1;

  group("export-frame receiver on frames from the model transmitter");

  /* A good frame, then a second one with nothing written */
  export_link_start(&l, bank, &c);
  deframe_run(&l, ST_DFE_EXPORT, 1080, &c, bank);
  status = mz_model_rxd_export_status(l.near);
  check("first frame writes 64 staging taps", c.writes, 64);
  check("each write at its coefficient's last bit with its value",
        c.bad_writes, 0);
  check("first frame good", c.good, 1);
  check("rate loaded once", c.rate_loads, 1);
  check("HOLD_FAR, FAR_ACK and LOCKED set", status & 0x13, 0x13);
  check("deframer in POSITION", (status >> 5) & 3, 2);
  check("FAR_BITS from the header", (status >> 8) & 7, 4);
  check("no marker", status & 4, 0);
  memset(&c, 0, sizeof(c));
  c.marker_symbol = -1;
  deframe_run(&l, ST_DFE_EXPORT, 1080, &c, bank);
  check("second frame good", c.good, 1);
  check("second frame writes nothing", c.writes, 0);
  check("no second rate load", c.rate_loads, 0);

  /* A corrupted frame before the first good one: counted bad, writes its
     taps, sets nothing, and the unlocked deframer finds the next frame at
     its position */
  link_start(&l, SLAVE);
  for (k = 0; k < 64; k++) mz_model_write_export(l.far, k + 1, bank[k]);
  for (n = 0; n < 40; n++) link_step(&l, ST_DUPLEX_TRAIN, ST_DUPLEX_TRAIN, 0);
  memset(&c, 0, sizeof(c));
  for (n = 0; n < 1080; n++) {
    int tap;
    int value;
    symbol_out far = send(l.far, ST_DFE_EXPORT, 4, 0, 0, 0, 0);
    int d0 = SAMPLE_SCALE * far.x;

    /* Flip the line symbol of coefficient bit 500 */
    if (mz_model_export_pos(l.far) == 500) d0 = -d0;
    send(l.near, l.near_state, 4, 0, 0, 0, 0);
    l.near_state = ST_DFE_EXPORT;
    receive(l.near, ST_DFE_EXPORT, 0, d0, 1, 0, 0, 0);
    decide(l.near, 0, 0, 0, 4);
    if (mz_model_rxd_pre_wr(l.near, &tap, &value)) c.writes++;
    c.good += mz_model_rxd_events(l.near) & 1;
    c.bad += (mz_model_rxd_events(l.near) >> 1) & 1;
  }
  status = mz_model_rxd_export_status(l.near);
  check("corrupted frame counted bad", c.bad, 1);
  check("corrupted frame not good", c.good, 0);
  check("corrupted frame still writes its taps", c.writes, 64);
  check("no flag after a bad frame", status & 0x17, 0);
  check("POSITION after a bad frame", (status >> 5) & 3, 2);
  memset(&c, 0, sizeof(c));
  c.marker_symbol = -1;
  deframe_run(&l, ST_DFE_EXPORT, 1080, &c, bank);
  check("next frame found at its position and good", c.good, 1);
  check("HOLD_FAR after the good frame", mz_model_rxd_export_status(l.near) & 1,
        1);

  /* Long runs of ones in the coefficient field are no marker */
  link_start(&l, MASTER);
  for (k = 0; k < 64; k++) mz_model_write_export(l.far, k + 1, -1);
  for (n = 0; n < 40; n++) link_step(&l, ST_DUPLEX_TRAIN, ST_DUPLEX_TRAIN, 0);
  memset(&c, 0, sizeof(c));
  c.marker_symbol = -1;
  for (k = 0; k < 64; k++) bank[k] = -1;
  deframe_run(&l, ST_DFE_EXPORT, 2160, &c, bank);
  check("two all-ones frames good", c.good, 2);
  check("1024 ones in the coefficient field are no marker",
        mz_model_rxd_export_status(l.near) & 4, 0);

  /* Switch-over: frame finished, marker at the frame position, then DATA
     decoded with the far end's index */
  for (n = 0; n < 700; n++) link_step(&l, ST_DFE_EXPORT, ST_DFE_EXPORT, 0);
  memset(&c, 0, sizeof(c));
  c.marker_symbol = -1;
  ones_run = 0;
  bad_beats = 0;
  beats = 0;
  for (n = 0; n < 2000; n++) {
    int far_state = mz_model_tx_kind(l.far) == 4 ? ST_DATA : ST_SWITCHOVER;
    int beat;
    int bits;
    int index;

    l.payload = (int)(lcg_next() & 0x3F);
    link_step(&l, far_state, ST_DFE_EXPORT, 0);
    index = mz_model_tx_data_index(l.far);
    if (index >= 0) payload[index % 64] = l.payload & 0xF;
    if (mz_model_marker_pos(l.far) >= 0) ones_run++;
    if (c.marker_symbol < 0 && (mz_model_rxd_export_status(l.near) & 4))
      c.marker_symbol = mz_model_marker_pos(l.far);
    if (first_index < 0 && l.d.rx_data)
      first_index = mz_model_tx_data_index(l.far);
    if (l.d.rx_data && mz_model_rxd_data_index(l.near) != index) bad_beats++;
    if (mz_model_rxd_beat(l.near, &beat, &bits)) {
      int from = mz_model_rxd_data_index(l.near) - 48;
      beats++;
      if (from < 0 || bits != 4 || beat != payload[from % 64]) bad_beats++;
    }
  }
  check("far end sent its marker", ones_run, 128);
  check("FAR_MARKER set on the last marker symbol", c.marker_symbol, 127);
  check("data mode starts with transmit DATA symbol 0", first_index, 0);
  check("beats released from receive DATA symbol 48 on", beats, 1444);
  check("receive index and beats match the far end's payload", bad_beats, 0);
}


/* Marker sent with its line symbols flipped at the given marker positions.
   A flip in the first 113 positions costs three marker bits through the
   descrambler (n, n + 14 and n + 15 for a master far end), one in the last
   13 positions costs only its own. Gives whether FAR_MARKER was set and
   whether the receiver entered data mode. */
static void marker_with_flips(const int *flips, int count, int *found,
                              int *data) {
  static int bank[64];
  link l;
  deframe_count c;
  int n;
  int k;

  export_link_start(&l, bank, &c);
  deframe_run(&l, ST_DFE_EXPORT, 1500, &c, bank);
  *found = 0;
  *data = 0;
  for (n = 0; n < 3000; n++) {
    int far_state = mz_model_tx_kind(l.far) == 4 ? ST_DATA : ST_SWITCHOVER;
    symbol_out far = send(l.far, far_state, l.bits, 0, 1, 0, 0);
    int d0 = SAMPLE_SCALE * far.x;
    int pos = mz_model_marker_pos(l.far);

    for (k = 0; k < count; k++)
      if (pos == flips[k]) d0 = -d0;
    send(l.near, l.near_state, l.bits, 0, 0, 0, 0);
    l.near_state = ST_DFE_EXPORT;
    l.rx = receive(l.near, ST_DFE_EXPORT, 0, d0, 1, 0, 0, 0);
    l.d = decide(l.near, 0, 0, 0, l.bits);
    if (mz_model_rxd_export_status(l.near) & 4) *found = 1;
    if (l.d.rx_data) *data = 1;
  }
}

static void test_rx_marker_errors(void) {
  static const int sixteen[] = {0, 20, 40, 60, 80, 120};
  static const int seventeen[] = {0, 20, 40, 60, 80, 120, 122};
  int found;
  int data;

  group("marker with 16 and 17 bit errors");
  marker_with_flips(sixteen, 0, &found, &data);
  check("clean marker found", found, 1);
  check("data mode after the clean marker", data, 1);
  marker_with_flips(sixteen, 6, &found, &data);
  check("marker with 16 bit errors found", found, 1);
  check("data mode after 16 bit errors", data, 1);
  marker_with_flips(seventeen, 7, &found, &data);
  check("marker with 17 bit errors not found", found, 0);
  check("no data mode after 17 bit errors", data, 0);
}

/* Fixed and floating-point chains on one synthetic loop: echo training,
   far-end training, duplex training, the export into the far precoder and
   DATA at 4 bits */
static double db_of(double ratio) {
  double octaves = 0.0;
  double u;
  double term;
  double ln = 0.0;
  int k;

  /* Reduce to [1, 2) and sum ln by its atanh series, which keeps the
     self-test free of the maths library */
  if (ratio <= 0.0) return -999.0;
  while (ratio >= 2.0) {
    ratio /= 2.0;
    octaves += 1.0;
  }
  while (ratio < 1.0) {
    ratio *= 2.0;
    octaves -= 1.0;
  }
  u = (ratio - 1.0) / (ratio + 1.0);
  term = u;
  for (k = 1; k < 40; k += 2) {
    ln += term / k;
    term *= u * u;
  }
  return 10.0 * (2.0 * ln + octaves * 0.69314718055994531) /
         2.30258509299404568;
}

static void test_rx_float(void) {
  static const int echo_start = 0;
  static const int far_start = 6000;
  static const int duplex_start = 9000;
  static const int data_start = 12000;
  static const int symbols = 17000;
  static const int settle = 1000;
  int near = 0;
  int far = 1;
  int near_x_last = 0;
  int far_x_last = 0;
  int state = ST_IDLE;
  double worst_training = 0.0;
  double fixed_sum = 0.0;
  int fixed_count = 0;
  double float_mse;
  int float_count;
  double gap;
  int n;
  int k;
  char name[96];

  group("floating-point chain beside the fixed-point chain");
  check("10 log10 of 1000", (int)(db_of(1000.0) * 1000.0 + 0.5), 30000);
  check("10 log10 of 0.5", (int)(db_of(0.5) * 1000.0 - 0.5), -3010);
  mz_model_init(4);
  mz_model_set_role(far, SLAVE);
  mz_model_set_role(near, MASTER);
  mz_model_rxd_enable(near, 1);
  mz_model_rxd_set_ffe(near, 0, 2 * FFE_REF_ONE, 10);
  mz_model_rxd_set_dfe(near, 8);
  mz_model_rx_set_dc_shift(near, 20);
  mz_model_float_reset(near);

  for (n = echo_start; n < symbols; n++) {
    int next = n < far_start      ? ST_ECHO_TRAIN
               : n < duplex_start ? ST_FAR_TRAIN
               : n < data_start   ? ST_DUPLEX_TRAIN
                                  : ST_DATA;
    int far_state = n < far_start      ? ST_IDLE
                    : n < duplex_start ? ST_ECHO_TRAIN
                                       : next;
    int noise = (int)(lcg_next() % 17) - 8;
    symbol_out far_out;
    symbol_out near_out;
    int d0;
    rxd_out d;
    double y;
    double e;

    /* Load the far precoder with the exported taps at the switch to DATA */
    if (n == data_start) {
      for (k = 1; k <= 64; k++) {
        mz_model_write_pre_stage(far, k, mz_model_rxd_export_tap(near, k));
      }
      mz_model_pre_load(far);
    }

    far_out = send(far, far_state, 4, 0, 1, (int)(lcg_next() & 0xF), 0);
    near_out = send(near, state, 4, 0, 1, (int)(lcg_next() & 0xF), 0);
    state = next;
    d0 = 8 * (far_out.x + far_x_last / 4) + 2 * near_x_last + noise;
    receive(near, state, 0, d0, 1, 0, 0, 0);
    d = decide(near, state != ST_ECHO_TRAIN, 0, 0, 4);
    if (n == data_start + settle) mz_model_float_mse_clear(near);
    mz_model_float_symbol(near, state, 0, d0, 1, near_out.x,
                          mz_model_tx_kind(near) != 0, 0,
                          state != ST_ECHO_TRAIN, 4, d.rx_data, &y, &e);

    if (state == ST_DUPLEX_TRAIN) {
      double gap_y = y - d.y / 32768.0;
      if (gap_y < 0) gap_y = -gap_y;
      if (gap_y > worst_training) worst_training = gap_y;
    }
    if (n >= data_start + settle) {
      fixed_sum += (d.e / 32768.0) * (d.e / 32768.0);
      fixed_count++;
    }
    near_x_last = near_out.x;
    far_x_last = far_out.x;
  }

  float_mse = mz_model_float_mse(near, &float_count);
  gap = db_of(fixed_sum / fixed_count) - db_of(float_mse);
  printf("  largest |y| difference in DUPLEX_TRAIN %.6f\n", worst_training);
  printf("  data-mode slicer MSE %.2f dB fixed, %.2f dB floating point, "
         "over %d symbols\n",
         db_of(fixed_sum / fixed_count), db_of(float_mse), float_count);
  check("float chain counts the same data symbols", float_count, fixed_count);
  sprintf(name, "training y of the two chains within 2^-10 (%.6f)",
          worst_training);
  check(name, worst_training < 1.0 / 1024, 1);
  sprintf(name, "fixed-point MSE within 0.5 dB of floating point (%.2f dB)",
          gap);
  check(name, gap < 0.5, 1);
}


/*
 * Far precoder into a channel whose postcursors are the exported taps
 * themselves, so that z(n) is a(n) on the extended constellation plus the
 * rounding of x(n). Every tap differs, some are negative and tap 64 is not
 * zero, so a wrong order, sign or scale of the export shows.
 */
static void test_precoder_link(void) {
  enum { far = 1, near = 0, symbols = 600 };
  int taps[65];
  int bits;
  int k;
  char name[96];

  group("precoder, modulo slicer and decoder on a channel equal to the taps");
  for (k = 1; k <= 64; k++) {
    taps[k] = (k % 2 ? 1 : -1) * (2600 >> (k / 8)) + 7 * k;
  }

  for (bits = 3; bits <= 6; bits++) {
    int payload[symbols];
    int history[65] = {0};
    int worst = 0;
    int errors = 0;
    int released = 0;
    int n;

    mz_model_init(2);
    mz_model_set_role(far, MASTER);
    for (k = 1; k <= 64; k++) mz_model_write_pre_stage(far, k, taps[k]);
    mz_model_pre_load(far);

    for (n = 0; n < symbols; n++) {
      symbol_out out;
      int64_t sum = 0;
      int z;
      int a;
      int valid;
      int beat;
      int beat_bits;
      int growth;

      /* Send one DATA symbol and form z(n) in Q4.15 */
      payload[n] = (int)(lcg_next() & ((1u << bits) - 1u));
      out = send(far, ST_DATA, bits, 0, 1, payload[n], 0);
      memmove(&history[1], &history[0], 64 * sizeof(history[0]));
      history[0] = out.x;
      for (k = 1; k <= 64; k++) sum += (int64_t)taps[k] * history[k];
      z = 16 * out.x + (int)mz_model_asr64(sum + 256, 9);

      /* Slice and decode it */
      a = mz_model_rx_tentative(z, bits);
      if (abs_diff(z, a) > worst) worst = abs_diff(z, a);
      mz_model_vit_symbol(near, z, bits, n == 0, 1, &valid, &beat, &beat_bits,
                          &growth);
      if (valid) {
        if (beat != payload[n - 47] || beat_bits != bits) errors++;
        released++;
      }
    }
    sprintf(name, "%d bits: slicer error at most 16 on every symbol (%d)",
            bits, worst);
    check(name, worst <= 16, 1);
    sprintf(name, "%d bits: every released beat equals the payload", bits);
    check(name, errors, 0);
    sprintf(name, "%d bits: beats released", bits);
    check(name, released, symbols - 47);
  }
}

static void test_rx_refusals(void) {
  int before;

  group("decision calls out of order are refused");
  mz_model_init(2);
  before = mz_model_error_count();
  fprintf(stderr, "(the next four errors are expected)\n");
  send(0, ST_IDLE, 5, 0, 0, 0, 0);
  receive(0, ST_IDLE, 0, 0, 1, 0, 0, 0);
  decide(0, 0, 0, 0, 5);
  mz_model_rxd_enable(0, 1);
  decide(0, 0, 0, 0, 5);
  send(0, ST_IDLE, 5, 0, 0, 0, 0);
  receive(0, ST_IDLE, 0, 0, 1, 0, 0, 0);
  decide(0, 0, 0, 0, 7);
  mz_model_rxd_set_dfe(0, 21);
  check("four refused calls", mz_model_error_count() - before, 4);
}

int main(void) {
  int refused;

  test_helpers();
  test_crc();
  test_mapper();
  test_trellis();
  test_scrambler();
  test_training();
  test_data_chain();
  test_precoder();
  test_export();
  test_pairs();
  test_bad_calls();
  test_reciprocal();
  test_power();
  test_power_filtered();
  test_front_end();
  test_echo_training();
  test_tx_on_hold();
  test_gears();
  test_update_arithmetic();
  test_acc_saturation();
  test_coef_window();
  test_echo_reset();
  test_unit_matches_pair();
  test_unit_reduced();
  test_branch_metrics();
  test_trellis_branches();
  test_acs_rules();
  test_decoder();
  test_sequencer();
  test_sequencer_stopped();
  test_sequencer_timeouts();
  test_growth_marker();
  refused = mz_model_error_count();
  test_rx_slicers();
  test_rx_timing();
  test_rx_updates();
  test_rx_dfe_mu_commit();
  test_rx_dfe_converges();
  test_rx_deframer();
  test_rx_marker_errors();
  test_rx_float();
  test_precoder_link();
  check("no call refused in the receiver checks", mz_model_error_count(),
        refused);
  test_rx_refusals();

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
