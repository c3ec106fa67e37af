/* Echo training run of the bit-exact and double models against the echo reduction target */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cec_model.h"
#include "cec_model_double.h"

#define RUN_SYMBOLS 60000
#define RUN_BLOCKS (RUN_SYMBOLS / 8)
#define MEASURE_SYMBOLS 2000
#define TARGET_DB 60.0
#define MATCH_DB 1.0
#define NOISE_DB 70.0
#define ECHO_TAPS_MAX 80
#define ADC_FULL 32768.0
#define FF_UNIT_CURSOR (1 << 22)
#define GAIN_ONE 256
#define MODE_TRAIN 1
#define FREEZE_FF 2
#define PI 3.14159265358979323846

/* Default configuration, read from the shared definitions */
struct defaults {
  int period;
  int nec;
  int nff;
  int nfb;
  int decim;
  int ec_start;
  int ec_final;
  int ff_start;
  int ff_final;
  int fb_start;
  int fb_final;
  int gear;
  int leak;
};

struct echo_case {
  const char *path;
  int nec;
  int pam_code;
  double peak;
  unsigned long long seed;
};

struct result {
  double fixed_db;
  double double_db;
  double fixed_trace[RUN_SYMBOLS / 10000];
  double double_trace[RUN_SYMBOLS / 10000];
  int flags;
};

/* Random numbers (splitmix64) */

static unsigned long long rng_state;

static unsigned long long rng_next(void) {
  unsigned long long z = (rng_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static double rng_uniform(void) { return (rng_next() >> 11) * (1.0 / 9007199254740992.0); }

static double rng_gauss(void) {
  double u1 = rng_uniform(), u2 = rng_uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

/* Shared definitions */

static int read_define(const char *text, const char *name, int *value) {
  char key[64];
  const char *at;
  const char *tick;

  snprintf(key, sizeof(key), "`define %s ", name);
  at = strstr(text, key);
  if (!at) return 0;
  at += strlen(key);
  tick = strchr(at, '\'');
  if (!tick || tick - at > 4) return 0;
  if (tick[1] != 'd') return 0;
  *value = atoi(tick + 2);
  return 1;
}

static int load_defaults(const char *path, struct defaults *d) {
  static char text[65536];
  size_t length;
  FILE *file = fopen(path, "r");
  int ok = 1;

  if (!file) {
    fprintf(stderr, "echo_run: cannot open %s\n", path);
    return 0;
  }
  length = fread(text, 1, sizeof(text) - 1, file);
  fclose(file);
  text[length] = 0;

  ok &= read_define(text, "CEC_RST_PERIOD", &d->period);
  ok &= read_define(text, "CEC_RST_NEC", &d->nec);
  ok &= read_define(text, "CEC_RST_NFF", &d->nff);
  ok &= read_define(text, "CEC_RST_NFB", &d->nfb);
  ok &= read_define(text, "CEC_RST_DECIM", &d->decim);
  ok &= read_define(text, "CEC_RST_EC_START", &d->ec_start);
  ok &= read_define(text, "CEC_RST_EC_FINAL", &d->ec_final);
  ok &= read_define(text, "CEC_RST_FF_START", &d->ff_start);
  ok &= read_define(text, "CEC_RST_FF_FINAL", &d->ff_final);
  ok &= read_define(text, "CEC_RST_FB_START", &d->fb_start);
  ok &= read_define(text, "CEC_RST_FB_FINAL", &d->fb_final);
  ok &= read_define(text, "CEC_RST_GEAR", &d->gear);
  ok &= read_define(text, "CEC_RST_LEAK", &d->leak);
  if (!ok) fprintf(stderr, "echo_run: a CEC_RST_* value is missing from %s\n", path);
  return ok;
}

/* Echo paths */

static int make_path(const char *name, double *h) {
  int i;

  memset(h, 0, ECHO_TAPS_MAX * sizeof(*h));
  if (!strcmp(name, "decay80")) {
    for (i = 0; i < 80; i++) h[i] = rng_gauss() * exp(-i / 20.0);
  } else if (!strcmp(name, "decay24")) {
    for (i = 0; i < 24; i++) h[i] = rng_gauss() * exp(-i / 6.0);
  } else if (!strcmp(name, "flat80")) {
    for (i = 0; i < 80; i++) h[i] = rng_gauss();
  } else if (!strcmp(name, "hybrid")) {
    /* strong main pulse, then a slow ringing tail */
    h[0] = 1.0;
    h[1] = -0.6;
    h[2] = 0.25;
    for (i = 3; i < 80; i++) h[i] = 0.3 * exp(-i / 25.0) * cos(0.35 * i) + 0.02 * rng_gauss();
  } else if (!strcmp(name, "bridge")) {
    /* decaying path with a reflection from a bridge tap near lag 60 */
    for (i = 0; i < 80; i++) h[i] = 0.8 * exp(-i / 4.0) * (i % 2 ? -1.0 : 1.0) + 0.05 * rng_gauss();
    for (i = 55; i < 70; i++) h[i] += 0.35 * sin(PI * (i - 55) / 15.0);
  } else {
    return 0;
  }
  return 1;
}

/* One case */

static double noise_db = NOISE_DB;

static double to_db(double echo, double residual) { return 10.0 * log10(echo / residual); }

static void run_case(const struct echo_case *ec, const struct defaults *defaults, struct result *result) {
  static int tx[RUN_SYMBOLS];
  static int rx[RUN_SYMBOLS];
  static double echo[RUN_SYMBOLS];
  double h[ECHO_TAPS_MAX];
  int levels = 4 << ec->pam_code;
  double peak = 0.0, scale, echo_power = 0.0, noise_rms;
  double fixed_power = 0.0, double_power = 0.0, window_echo = 0.0, window_fixed = 0.0, window_double = 0.0;
  struct cec_double_port *dbl = calloc(1, sizeof(*dbl));
  struct cec_double_config cfg;
  struct defaults case_defaults = *defaults;
  const struct defaults *d = &case_defaults;
  int i, n, k, s;

  /* A case with its own echo length keeps it under --nec */
  if (ec->nec != 0) case_defaults.nec = ec->nec;
  rng_state = ec->seed;
  if (!dbl || !make_path(ec->path, h)) {
    fprintf(stderr, "echo_run: bad case %s\n", ec->path);
    exit(2);
  }

  /* transmit levels and echo at the ADC */
  for (n = 0; n < RUN_SYMBOLS; n++) tx[n] = 2 * (int)(rng_uniform() * levels) - (levels - 1);
  for (n = 0; n < RUN_SYMBOLS; n++) {
    double sum = 0.0;
    for (i = 0; i < ECHO_TAPS_MAX && i <= n; i++) sum += h[i] * tx[n - i];
    echo[n] = sum;
    if (fabs(sum) > peak) peak = fabs(sum);
  }
  scale = ec->peak / peak;
  for (n = 0; n < RUN_SYMBOLS; n++) {
    echo[n] *= scale;
    echo_power += echo[n] * echo[n];
  }
  echo_power /= RUN_SYMBOLS;

  /* receive codes: rounded echo plus noise, clipped to 16 bits */
  noise_rms = sqrt(echo_power * pow(10.0, -noise_db / 10.0));
  for (n = 0; n < RUN_SYMBOLS; n++) {
    double code = floor((echo[n] + noise_rms * rng_gauss()) * ADC_FULL + 0.5);
    if (code > 32767.0) code = 32767.0;
    if (code < -32768.0) code = -32768.0;
    rx[n] = (int)code;
  }

  /* bit-exact model, port 0 at pool word 0 */
  cec_model_init();
  for (i = 0; i < 8 * cec_model_rows(d->nec, d->nff, d->nfb); i++) {
    int index;
    if (cec_model_word_tap(d->nec, d->nff, d->nfb, i, &index) == CEC_MODEL_KIND_FF && index == 0)
      cec_model_pool_write(i, FF_UNIT_CURSOR);
  }
  cec_model_configure(0, d->period, d->nec, d->nff, d->nfb, 0, MODE_TRAIN, ec->pam_code, d->decim, FREEZE_FF,
                      d->ec_start, d->ec_final, d->ff_start, d->ff_final, d->fb_start, d->fb_final, d->gear,
                      d->leak, GAIN_ONE);

  /* double model, same configuration */
  memset(&cfg, 0, sizeof(cfg));
  cfg.nec = d->nec;
  cfg.nff = d->nff;
  cfg.nfb = d->nfb;
  cfg.mode = MODE_TRAIN;
  cfg.pam_code = ec->pam_code;
  cfg.decim_code = d->decim;
  cfg.freeze = FREEZE_FF;
  cfg.ec_start = d->ec_start;
  cfg.ec_final = d->ec_final;
  cfg.ff_start = d->ff_start;
  cfg.ff_final = d->ff_final;
  cfg.fb_start = d->fb_start;
  cfg.fb_final = d->fb_final;
  cfg.gear_interval = d->gear;
  cfg.leak = d->leak;
  cfg.gain = GAIN_ONE;
  cec_double_reset(dbl);
  dbl->ff[0] = 1.0;
  cec_double_configure(dbl, &cfg);

  for (k = 0; k < RUN_BLOCKS; k++) {
    int dec[8], soft[8], user[8], z[8], est[8];
    int ddec[8];
    double dsoft[8];

    cec_model_block(0, &rx[8 * k], &tx[8 * k], dec, soft, user);
    cec_model_last_z(0, z, est);
    cec_double_block(dbl, &rx[8 * k], &tx[8 * k], ddec, dsoft);

    for (s = 0; s < 8; s++) {
      n = 8 * k + s;
      double zf = z[s] / 1048576.0;
      double zd = dbl->last_z[s];
      if (n >= RUN_SYMBOLS - MEASURE_SYMBOLS) {
        fixed_power += zf * zf;
        double_power += zd * zd;
      }
      window_echo += echo[n] * echo[n];
      window_fixed += zf * zf;
      window_double += zd * zd;
      if ((n + 1) % 10000 == 0) {
        result->fixed_trace[n / 10000] = to_db(window_echo, window_fixed);
        result->double_trace[n / 10000] = to_db(window_echo, window_double);
        window_echo = window_fixed = window_double = 0.0;
      }
    }
  }

  window_echo = 0.0;
  for (n = RUN_SYMBOLS - MEASURE_SYMBOLS; n < RUN_SYMBOLS; n++) window_echo += echo[n] * echo[n];
  result->fixed_db = to_db(window_echo, fixed_power);
  result->double_db = to_db(window_echo, double_power);
  result->flags = cec_model_flags(0);
  free(dbl);
}

/* Echo length 0 takes the default or --nec. The 256-tap cases cover the
   longest canceller on paths of at most 80 symbols. */
static const struct echo_case cases[] = {
    {"decay80", 0, 0, 0.4, 101},   {"decay80", 0, 1, 0.4, 102},   {"decay80", 0, 2, 0.4, 103},
    {"decay24", 0, 0, 0.3, 201},   {"decay24", 0, 2, 0.3, 202},   {"flat80", 0, 0, 0.5, 301},
    {"flat80", 0, 2, 0.5, 302},    {"hybrid", 0, 0, 0.4, 401},    {"hybrid", 0, 2, 0.4, 402},
    {"bridge", 0, 0, 0.5, 501},    {"bridge", 0, 1, 0.5, 503},    {"bridge", 0, 2, 0.5, 502},
    {"decay80", 0, 3, 0.4, 104},   {"hybrid", 0, 3, 0.4, 403},    {"decay80", 256, 0, 0.4, 601},
    {"decay80", 256, 2, 0.4, 602}, {"decay24", 256, 0, 0.3, 603}, {"decay24", 256, 2, 0.3, 604},
    {"flat80", 256, 1, 0.5, 605},  {"hybrid", 256, 3, 0.4, 606},  {"bridge", 256, 2, 0.5, 607},
};

static int parse_int_option(const char *arg, const char *name, int *value) {
  size_t length = strlen(name);
  if (strncmp(arg, name, length) || arg[length] != '=') return 0;
  *value = atoi(arg + length + 1);
  return 1;
}

int main(int argc, char **argv) {
  const char *defs_path = "rtl/cec_defs.vh";
  struct defaults d;
  int overridden = 0, trace = 0, failures = 0, run = 0;
  int count = (int)(sizeof(cases) / sizeof(cases[0]));
  int set = 0;
  int i, j;

  for (i = 1; i < argc; i++)
    if (!strncmp(argv[i], "--defs=", 7)) defs_path = argv[i] + 7;
  if (!load_defaults(defs_path, &d)) return 2;

  /* Overrides try out a candidate default before it goes into the shared definitions. */
  for (i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "--defs=", 7)) continue;
    if (!strcmp(argv[i], "--trace")) {
      trace = 1;
      continue;
    }
    /* Case sets: 1 the cases at the default echo length, 2 the 256-tap cases */
    if (!strcmp(argv[i], "--default-taps") || !strcmp(argv[i], "--long-taps")) {
      set = argv[i][2] == 'd' ? 1 : 2;
      continue;
    }
    if (parse_int_option(argv[i], "--ec-start", &d.ec_start) || parse_int_option(argv[i], "--ec-final", &d.ec_final) ||
        parse_int_option(argv[i], "--gear", &d.gear) || parse_int_option(argv[i], "--decim", &d.decim) ||
        parse_int_option(argv[i], "--nec", &d.nec)) {
      overridden = 1;
      continue;
    }
    if (!strncmp(argv[i], "--noise-db=", 11)) {
      noise_db = atof(argv[i] + 11);
      overridden = 1;
      continue;
    }
    fprintf(stderr, "echo_run: unknown option %s\n", argv[i]);
    return 2;
  }

  printf("Echo training, Nec %d unless given, Nff %d (frozen unit cursor), Nfb %d, decimation code %d, gain 1.0\n",
         d.nec, d.nff, d.nfb, d.decim);
  printf("Echo steps %d to %d, gear interval %d blocks, leakage %d\n", d.ec_start, d.ec_final, d.gear, d.leak);
  if (overridden) printf("Settings overridden on the command line\n");
  printf("Noise %.0f dB below the echo power, reduction over symbols %d to %d\n\n", noise_db,
         RUN_SYMBOLS - MEASURE_SYMBOLS, RUN_SYMBOLS - 1);
  printf("%-8s %4s %-6s %5s %10s %10s %7s %s\n", "path", "Nec", "PAM", "peak", "fixed dB", "double dB", "diff",
         "result");

  for (i = 0; i < count; i++) {
    struct result r;
    double diff;
    int pass;

    if ((set == 1 && cases[i].nec != 0) || (set == 2 && cases[i].nec == 0)) continue;
    run++;
    memset(&r, 0, sizeof(r));
    run_case(&cases[i], &d, &r);
    diff = r.fixed_db - r.double_db;
    pass = r.fixed_db >= TARGET_DB && fabs(diff) <= MATCH_DB;
    if (!pass) failures++;
    printf("%-8s %4d PAM-%-2d %5.2f %10.2f %10.2f %7.2f %s%s\n", cases[i].path,
           cases[i].nec != 0 ? cases[i].nec : d.nec, 4 << cases[i].pam_code, cases[i].peak,
           r.fixed_db, r.double_db, diff, pass ? "pass" : "FAIL", r.flags & CEC_MODEL_FLAG_SAT ? " (saturated)" : "");

    /* One line per missed check, so that a known miss can be told from any other */
    if (!(r.fixed_db >= TARGET_DB))
      printf("FAIL %s %d PAM-%d: echo reduction %.2f dB, against %.0f dB\n", cases[i].path,
             cases[i].nec != 0 ? cases[i].nec : d.nec, 4 << cases[i].pam_code, r.fixed_db, TARGET_DB);
    if (!(fabs(diff) <= MATCH_DB))
      printf("FAIL %s %d PAM-%d: %.2f dB from the double model, against %.0f dB\n", cases[i].path,
             cases[i].nec != 0 ? cases[i].nec : d.nec, 4 << cases[i].pam_code, diff, MATCH_DB);
    if (trace) {
      printf("    fixed ");
      for (j = 0; j < RUN_SYMBOLS / 10000; j++) printf(" %6.1f", r.fixed_trace[j]);
      printf("\n    double");
      for (j = 0; j < RUN_SYMBOLS / 10000; j++) printf(" %6.1f", r.double_trace[j]);
      printf("\n");
    }
  }

  printf("\n%d passed, %d failed (target >= %.0f dB, within %.0f dB of the double model)\n", run - failures,
         failures, TARGET_DB, MATCH_DB);
  return (failures || run == 0) ? 1 : 0;
}
