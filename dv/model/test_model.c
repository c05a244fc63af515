#include <stdio.h>

#include "wv_model.h"

static int checks;
static int failures;

static void check(const char *what, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    printf("FAIL %s: got %lld, want %lld\n", what, got, want);
  }
}

// V TRIM
static void test_vtrim(void) {
  wvm_vtrim_reset();

  // unity gain, offset and rounding
  wvm_vtrim_config(0, 16384, 0, 0, 0);
  check("vtrim unity", wvm_vtrim_step(100, 0, 0), 1600);
  wvm_vtrim_config(32, 24576, 0, 0, 0);
  check("vtrim gain 1.5", wvm_vtrim_step(100, 0, 0), 2352);
  wvm_vtrim_config(0, 1, 0, 0, 0);
  check("vtrim round down", wvm_vtrim_step(1, 0, 0), 0);
  wvm_vtrim_config(17, 8192, 0, 0, 0);
  check("vtrim half at -1", wvm_vtrim_step(1, 0, 0), 0);
  wvm_vtrim_config(17, 8193, 0, 0, 0);
  check("vtrim floor below -1/2", wvm_vtrim_step(1, 0, 0), -1);
  wvm_vtrim_config(0xFFFF, 16384, 0, 0, 0);  // 16-bit pattern of -1
  check("vtrim offset sign", wvm_vtrim_step(2, 0, 0), 33);

  // saturation at 18 bits
  wvm_vtrim_config(-32768, 65535, 0, 0, 0);
  check("vtrim sat high", wvm_vtrim_step(4095, 0, 0), 131071);
  wvm_vtrim_config(32767, 65535, 0, 0, 0);
  check("vtrim large negative", wvm_vtrim_step(0, 0, 0), -131066);

  // two-entry table converging on the mean of 100 and 90, idle until both
  // offsets have a raw value
  wvm_vtrim_reset();
  wvm_vtrim_config(0, 16384, 1, 0, 1);
  check("ripple s1", wvm_vtrim_step(100, 0, 1), 1600);
  check("ripple t0 s1", wvm_vtrim_ripple(0), 0);
  check("ripple s2", wvm_vtrim_step(90, 1, 1), 1440);
  check("ripple t1 s2", wvm_vtrim_ripple(1), -80);
  check("ripple s3", wvm_vtrim_step(100, 0, 1), 1600);
  check("ripple t0 s3", wvm_vtrim_ripple(0), 80);
  check("ripple s4", wvm_vtrim_step(90, 1, 1), 1520);
  check("ripple t1 s4", wvm_vtrim_ripple(1), -80);
  check("ripple s5", wvm_vtrim_step(100, 0, 1), 1520);
  check("ripple s6", wvm_vtrim_step(90, 1, 1), 1520);

  // frozen learning keeps the table
  check("frozen sample", wvm_vtrim_step(50, 0, 0), 720);
  check("frozen table", wvm_vtrim_ripple(0), 80);

  // restart clears table and history
  wvm_vtrim_restart();
  check("restart t0", wvm_vtrim_ripple(0), 0);
  check("restart t1", wvm_vtrim_ripple(1), 0);
  check("restart sample", wvm_vtrim_step(100, 0, 0), 1600);

  // learning filter with shift 2, idle until both offsets have a raw value,
  // odd average floors, steps rounded
  wvm_vtrim_reset();
  wvm_vtrim_config(0, 16384, 1, 2, 1);
  check("shift2 s1", wvm_vtrim_step(100, 0, 1), 1600);
  check("shift2 t0", wvm_vtrim_ripple(0), 0);
  wvm_vtrim_step(90, 1, 1);
  check("shift2 t1", wvm_vtrim_ripple(1), -20);
  check("shift2 s3", wvm_vtrim_step(99, 0, 1), 1584);
  check("shift2 t0 again", wvm_vtrim_ripple(0), 18);  // avg 1512, 72 >>> 2
  wvm_vtrim_step(91, 1, 1);  // avg (1584 + 1456) / 2 = 1520, (-44) >>> 2
  check("shift2 t1 again", wvm_vtrim_ripple(1), -31);
  wvm_vtrim_step(90, 1, 1);  // avg floor(3024 / 2) = 1512, (-72 + 31 + 2) >>> 2 = -10
  check("shift2 rounded step", wvm_vtrim_ripple(1), -41);

  // table entry saturates at 12 bits
  wvm_vtrim_reset();
  wvm_vtrim_config(0, 16384, 1, 0, 1);
  wvm_vtrim_step(0, 1, 1);
  wvm_vtrim_step(4095, 0, 1);  // avg 32760
  check("ripple sat high", wvm_vtrim_ripple(0), 2047);
  wvm_vtrim_reset();
  wvm_vtrim_config(32767, 16384, 1, 0, 1);
  wvm_vtrim_step(4095, 1, 1);  // raw 32753
  wvm_vtrim_step(0, 0, 1);     // avg floor(-14 / 2) = -7
  check("ripple sat low", wvm_vtrim_ripple(0), -2048);

  // four-entry table idle until the last offset arrives, also after a restart
  wvm_vtrim_reset();
  wvm_vtrim_config(0, 16384, 2, 0, 1);
  wvm_vtrim_step(100, 0, 1);
  wvm_vtrim_step(104, 1, 1);
  wvm_vtrim_step(108, 2, 1);
  check("seed t0", wvm_vtrim_ripple(0), 0);
  check("seed t1", wvm_vtrim_ripple(1), 0);
  check("seed t2", wvm_vtrim_ripple(2), 0);
  check("seed last sample", wvm_vtrim_step(112, 3, 1), 1792);
  check("seed t3", wvm_vtrim_ripple(3), 96);  // avg (1600 + 1664 + 1728 + 1792) / 4 = 1696
  wvm_vtrim_step(100, 0, 1);
  check("seed t0 next", wvm_vtrim_ripple(0), -96);
  wvm_vtrim_restart();
  wvm_vtrim_step(100, 0, 1);
  wvm_vtrim_step(104, 1, 1);
  wvm_vtrim_step(108, 2, 1);
  check("seed after restart", wvm_vtrim_step(100, 0, 1), 1600);
  check("seed t0 after restart", wvm_vtrim_ripple(0), 0);

  // one-entry table stays zero
  wvm_vtrim_reset();
  wvm_vtrim_config(0, 16384, 0, 0, 1);
  wvm_vtrim_step(100, 0, 1);
  wvm_vtrim_step(37, 0, 1);
  check("single entry", wvm_vtrim_ripple(0), 0);
  check("single entry sample", wvm_vtrim_step(37, 0, 1), 592);

  // learning disabled
  wvm_vtrim_reset();
  wvm_vtrim_config(0, 16384, 1, 0, 0);
  wvm_vtrim_step(100, 0, 1);
  check("learning off", wvm_vtrim_ripple(0), 0);
}

// I TRIM
static void test_itrim(void) {
  check("itrim unity", wvm_itrim(512, 0, 16384), 8192);
  check("itrim offset", wvm_itrim(0, 100, 16384), -100);
  check("itrim offset sign", wvm_itrim(0, 0x3FFF, 16384), 1);
  check("itrim gain 0.75", wvm_itrim(3, 4, 12288), 33);
  check("itrim sat high", wvm_itrim(1023, -8192, 65535), 32767);
  check("itrim large negative", wvm_itrim(0, 8191, 65535), -32764);

  // midpoint correction at 12 V, 0.8 V and 150 nH with 0.125 A per code
  check("tap at 42 taps per tick", wvm_isense_tap(43008), 390);
  check("tap at 4 taps per tick", wvm_isense_tap(4096), 4095);
  check("slope on", wvm_isense_slope(3000, 25600, 6991, 0), 38232);
  check("slope vin", wvm_isense_slope(3000, 25600, 6991, 1), 40962);
  check("slope above vin", wvm_isense_slope(100, 25600, 6991, 0), 0);
  // 10 ticks from a late on edge, 16 taps at the off edge, sampled at 5 ticks:
  // f = 6242 >> 2 = 1560, g = 12092 >> 2 = 3023, early = 4583, late part 0
  check("correction early", wvm_icorrect(1, 10, 1, 16, 390, 5, 38232, 40962), 1377076);
  // 4-tick pulse sampled 2 ticks after its off edge
  check("correction late", wvm_icorrect(1, 4, 0, 0, 390, 6, 38232, 40962), -4536064);
  check("correction on plan", wvm_icorrect(0, 10, 1, 16, 390, 5, 38232, 40962), 8192);
  check("itrim corrected", wvm_itrim_corrected(512, 1024, 16384, 1085856), 7234);
  check("itrim rounding only", wvm_itrim_corrected(512, 1024, 16384, 8192), 7168);
}


// COMPENSATOR
static void comp_setup(int kp, int ki, int kd, int shift, int int_min, int int_max) {
  wvm_comp_reset();
  wvm_comp_bank(0, kp, ki, kd, shift, int_min, int_max);
  wvm_comp_limits(100000, 64, 3);
}

static void test_comp(void) {
  // P, I and D with shift 0, reference 100 ADC LSB
  comp_setup(2, 1, 3, 0, 0, 100000);
  check("comp e5", wvm_comp_step(1600, 1520, 1, 0, 0, 0), 30);
  check("comp integ", wvm_comp_integrator(), 5LL << 16);
  check("comp e5 again", wvm_comp_step(1600, 1520, 1, 0, 0, 0), 20);
  check("comp e2", wvm_comp_step(1600, 1568, 1, 0, 0, 0), 7);
  check("comp e-2 low clamp", wvm_comp_step(1600, 1640, 1, 0, 0, 0), 0);
  check("comp integ after e-2", wvm_comp_integrator(), 10LL << 16);
  check("comp sat_lo holds", wvm_comp_step(1600, 1640, 1, 0, 0, 0), 6);
  check("comp integ held", wvm_comp_integrator(), 10LL << 16);
  check("comp runs again", wvm_comp_step(1600, 1640, 1, 0, 0, 0), 4);
  check("comp invalid", wvm_comp_step(1600, 0, 0, 0, 0, 0), 4);
  check("comp invalid integ", wvm_comp_integrator(), 8LL << 16);
  check("comp zero bin +7", wvm_comp_step(1600, 1593, 1, 0, 0, 0), 14);
  check("comp zero bin -8", wvm_comp_step(1600, 1608, 1, 0, 0, 0), 8);
  check("comp -9 rounds to -1", wvm_comp_step(1600, 1609, 1, 0, 0, 0), 2);
  check("comp integ -1", wvm_comp_integrator(), 7LL << 16);

  // holds from the tag and the distributor
  check("comp tag hold", wvm_comp_step(1600, 1520, 1, 0, 1, 0), 35);
  check("comp tag hold integ", wvm_comp_integrator(), 7LL << 16);
  check("comp dist hold", wvm_comp_step(1600, 1520, 1, 0, 0, 1), 17);
  check("comp dist hold integ", wvm_comp_integrator(), 7LL << 16);

  // output clamp at the smaller limit, integrator hold on sat_hi
  comp_setup(2, 1, 3, 0, 0, 100000);
  wvm_comp_limits(100, 64, 3);
  check("comp clamp ontime_max", wvm_comp_step(1600, 0, 1, 0, 0, 0), 100);
  check("comp clamp integ", wvm_comp_integrator(), 100LL << 16);
  check("comp sat_hi holds", wvm_comp_step(1600, 0, 1, 0, 0, 0), 100);
  check("comp sat_hi integ", wvm_comp_integrator(), 100LL << 16);
  check("comp sat_hi lets I < 0", wvm_comp_step(1600, 1640, 1, 0, 0, 0), 0);
  check("comp sat_hi I < 0 integ", wvm_comp_integrator(), 98LL << 16);
  comp_setup(0, 0, 0, 0, -500000, 500000);
  wvm_comp_limits(200000, 64, 3);
  wvm_comp_preset(40000);
  check("comp clamp period", wvm_comp_step(1600, 1600, 1, 0, 0, 0), 31232);
  wvm_comp_preset(150000);
  wvm_comp_limits(200000, 256, 31);
  check("comp clamp P 256", wvm_comp_step(1600, 1600, 1, 0, 0, 0), 115200);

  // integrator limits, negative limit given as a 20-bit pattern
  comp_setup(0, 100, 0, 0, 50, 150);
  check("comp int_max first", wvm_comp_step(1600, 1520, 1, 0, 0, 0), 150);
  check("comp int_max", wvm_comp_step(1600, 1520, 1, 0, 0, 0), 150);
  check("comp int_max integ", wvm_comp_integrator(), 150LL << 16);
  for (int n = 0; n < 4; n++) wvm_comp_step(1600, 1760, 1, 0, 0, 0);
  check("comp int_min integ", wvm_comp_integrator(), 50LL << 16);

  // post-shift with floor
  comp_setup(3, 0, 0, 2, -100000, 100000);
  wvm_comp_preset(1000);
  check("comp preset integ", wvm_comp_integrator(), 1000LL << 16);
  check("comp shift 2 e5", wvm_comp_step(1600, 1520, 1, 0, 0, 0), 1003);
  check("comp shift 2 e-5", wvm_comp_step(1600, 1680, 1, 0, 0, 0), 996);
  comp_setup(65536 - 1, 0, 0, 20, -100000, 100000);  // shift above 16 counts as 16
  wvm_comp_preset(1000);
  check("comp shift 20", wvm_comp_step(1600, 0, 1, 0, 0, 0), 1099);

  // error and difference saturate at 14 bits
  comp_setup(1, 0, 1, 0, -100000, 100000);
  wvm_comp_limits(262143, 256, 3);
  wvm_comp_preset(20000);
  check("comp e sat", wvm_comp_step(65535, 0x20000, 1, 0, 0, 0), 20000 + 8191 + 8191);
  check("comp de sat", wvm_comp_step(0, 0x1FFFF, 1, 0, 0, 0), 20000 - 8192 - 8192);

  // bumpless bank switch
  comp_setup(2, 1, 3, 0, 0, 100000);
  wvm_comp_bank(1, 10, 1, 0, 0, 0, 100000);
  wvm_comp_step(1600, 1520, 1, 0, 0, 0);
  check("comp before switch", wvm_comp_step(1600, 1520, 1, 0, 0, 0), 20);
  check("comp switch keeps u", wvm_comp_step(1600, 1568, 1, 1, 0, 0), 20);
  check("comp switch integ", wvm_comp_integrator(), 0);
  check("comp after switch", wvm_comp_step(1600, 1568, 1, 1, 0, 0), 22);
  check("comp switch ignores hold", wvm_comp_step(1600, 1520, 1, 0, 1, 1), 22);
  check("comp switch ignores hold integ", wvm_comp_integrator(), 3LL << 16);
  check("comp switch clamps integ", wvm_comp_step(1600, 1520, 1, 1, 0, 0), 50);
  check("comp switch clamped integ", wvm_comp_integrator(), 0);
  wvm_comp_reset();
  wvm_comp_bank(2, 4, 0, 0, 0, 0xFFFF6, 10);
  wvm_comp_limits(1000, 64, 3);
  check("comp first token bank 2", wvm_comp_step(1600, 1568, 1, 2, 0, 0), 0);
  check("comp first token integ", wvm_comp_integrator(), -(8LL << 16));

  // random switches stay bumpless while the integrator is inside its limits
  unsigned seed = 7;
  int switches = 0;
  int bumps = 0;
  int bank_prev = 0;
  int u_prev = 50000;
  wvm_comp_reset();
  wvm_comp_limits(262143, 256, 3);
  for (int b = 0; b < 8; b++) wvm_comp_bank(b, 30 * b + 5, b + 1, 40 - b, b, -500000, 500000);
  wvm_comp_preset(50000);
  for (int n = 0; n < 4000; n++) {
    seed = seed * 1103515245u + 12345u;
    int bank = (seed >> 28) < 3 ? (int)((seed >> 16) & 7) : bank_prev;
    int volt = 1600 + (int)((seed >> 4) % 161) - 80;
    int u = wvm_comp_step(1600, volt, 1, bank, 0, 0);
    long long integ = wvm_comp_integrator();
    if (bank != bank_prev && integ > -(500000LL << 16) && integ < (500000LL << 16)) {
      switches++;
      bumps += u != u_prev;
    }
    bank_prev = bank;
    u_prev = u;
  }
  check("comp random bumpless switches", bumps, 0);
  check("comp random switches seen", switches > 500, 1);

  // the exit from diode emulation resumes at the on-time given with its
  // token, whatever u was before entry, and P and D act on the present error
  comp_setup(2, 1, 3, 0, 0, 100000);
  wvm_comp_preset(5000);
  wvm_comp_resume(2184);
  wvm_comp_light(1, 300);
  check("light entry u", wvm_comp_step(1600, 1600, 1, 0, 0, 0), 300);
  check("light holds u", wvm_comp_step(1600, 1600, 1, 0, 0, 0), 300);
  wvm_comp_light(0, 300);
  check("light exit u", wvm_comp_step(1600, 1568, 1, 0, 0, 0), 2194);
  check("light exit integ", wvm_comp_integrator(), 2184LL << 16);
  wvm_comp_resume(7000);
  check("resume only at the exit", wvm_comp_step(1600, 1600, 1, 0, 0, 0), 2178);

  // the resume is clamped to the limits of the bank it enters, and an exit
  // by an N change takes it as well
  comp_setup(2, 1, 3, 0, 0, 2000);
  wvm_comp_bank(1, 2, 1, 3, 0, 0, 100000);
  wvm_comp_preset(1000);
  wvm_comp_light(1, 300);
  wvm_comp_step(1600, 1600, 1, 0, 0, 0);
  wvm_comp_light(0, 300);
  wvm_comp_resume(2184);
  check("light exit clamped u", wvm_comp_step(1600, 1568, 1, 0, 0, 0), 2010);
  check("light exit clamped integ", wvm_comp_integrator(), 2000LL << 16);
  wvm_comp_light(1, 400);
  wvm_comp_step(1600, 1600, 1, 0, 0, 0);
  wvm_comp_light(0, 400);
  wvm_comp_resume(3000);
  check("light exit by N change u", wvm_comp_step(1600, 1600, 1, 1, 0, 0), 3000);
  check("light exit by N change integ", wvm_comp_integrator(), 3000LL << 16);
}


// SETTLED BAND
static void steps(int count, int volt, int bank) {
  for (int n = 0; n < count; n++) wvm_comp_step(1600, volt, 1, bank, 0, 0);
}

static void test_comp_settled(void) {
  // settles on the 32nd small error, which is already quiet
  comp_setup(2, 1, 3, 0, 0, 100000);
  wvm_comp_preset(1000);
  steps(31, 1600, 0);
  check("settle on token 32", wvm_comp_step(1600, 1584, 1, 0, 0, 0), 1000);
  check("settled I at 1/32", wvm_comp_integrator(), (1000LL << 16) + 2048);
  check("settled e2 quiet", wvm_comp_step(1600, 1568, 1, 0, 0, 0), 1000);
  check("settled e2 integ", wvm_comp_integrator(), (1000LL << 16) + 6144);
  check("e3 leaves against e_prev 0", wvm_comp_step(1600, 1552, 1, 0, 0, 0), 1018);
  check("tracking after leaving", wvm_comp_step(1600, 1600, 1, 0, 0, 0), 994);

  // a run whose errors sum past 4 does not settle
  comp_setup(5, 0, 0, 0, 0, 100000);
  wvm_comp_preset(1000);
  steps(31, 1584, 0);
  check("run sum 32 not quiet", wvm_comp_step(1600, 1584, 1, 0, 0, 0), 1005);
  check("run sum 32 not settled", wvm_comp_step(1600, 1568, 1, 0, 0, 0), 1010);

  // bank switch and preset restart the state
  comp_setup(5, 0, 0, 0, 0, 100000);
  wvm_comp_bank(1, 7, 0, 0, 0, 0, 100000);
  wvm_comp_preset(1000);
  steps(32, 1600, 0);
  check("settled on bank 0", wvm_comp_step(1600, 1584, 1, 0, 0, 0), 1000);
  check("bank switch tracks", wvm_comp_step(1600, 1584, 1, 1, 0, 0), 1000);
  check("bank switch integ", wvm_comp_integrator(), 993LL << 16);
  check("not settled after switch", wvm_comp_step(1600, 1568, 1, 1, 0, 0), 1007);
  steps(32, 1600, 1);
  check("settled on bank 1", wvm_comp_step(1600, 1568, 1, 1, 0, 0), 993);
  wvm_comp_preset(2000);
  check("not settled after preset", wvm_comp_step(1600, 1568, 1, 1, 0, 0), 2014);

  // a quiet token keeps u until the integrator has moved a whole LSB
  comp_setup(0, 34, 0, 0, 0, 100000);
  wvm_comp_preset(1000);
  steps(32, 1600, 0);
  check("keep inside the cell", wvm_comp_step(1600, 1584, 1, 0, 0, 0), 1000);
  check("keep integ", wvm_comp_integrator(), (1000LL << 16) + 69632);
  check("leave the cell upward", wvm_comp_step(1600, 1584, 1, 0, 0, 0), 1002);
  check("leave the cell downward", wvm_comp_step(1600, 1616, 1, 0, 0, 0), 1001);

  // an invalid sample keeps the settled state
  comp_setup(5, 0, 0, 0, 0, 100000);
  wvm_comp_preset(1000);
  steps(32, 1600, 0);
  check("invalid while settled", wvm_comp_step(1600, 0, 0, 0, 0, 0), 1000);
  check("still settled", wvm_comp_step(1600, 1568, 1, 0, 0, 0), 1000);
}

// COMB
static void test_comb(void) {
  wvm_comb_reset();
  check("comb N1", wvm_comb_step(1000, 1, -5), 995);
  check("comb N1 residue sign", wvm_comb_step(1000, 1, 0x1FFFFF), 999);

  // N = 2 rounds half up
  wvm_comb_reset();
  check("comb N2 first", wvm_comb_step(1000, 2, 0), 500);
  check("comb N2 half", wvm_comb_step(1001, 2, 0), 1001);

  // N = 3 window of three
  wvm_comb_reset();
  check("comb N3 s1", wvm_comb_step(300, 3, 0), 100);
  check("comb N3 s2", wvm_comb_step(600, 3, 0), 300);
  check("comb N3 s3", wvm_comb_step(900, 3, 7), 607);
  check("comb N3 s4", wvm_comb_step(1200, 3, 0), 900);
  // a token of a transient event enters the sum like any other
  check("comb N3 event", wvm_comb_step(5000, 3, 0), 2367);
  check("comb N3 after event", wvm_comb_step(1500, 3, 0), 2567);
  check("comb last", wvm_comb_last_output(), 2567);

  // N change refills with the last output
  check("comb N3 to 2", wvm_comb_step(1000, 2, 0), 1784);
  check("comb N2 next", wvm_comb_step(1000, 2, 0), 1000);
  check("comb N2 to 8", wvm_comb_step(1000, 8, 0), 1000);
  check("comb N8 step", wvm_comb_step(1800, 8, 0), 1100);
  check("comb N8 to 5", wvm_comb_step(1100, 5, 0), 1100);

  // a start refills from the preset
  wvm_comb_start(2000);
  check("comb start N3", wvm_comb_step(2600, 3, 0), 2200);
  check("comb start next", wvm_comb_step(2600, 3, 0), 2400);
  wvm_comb_start(2000);
  check("comb start N4", wvm_comb_step(5000, 4, 0), 2750);
  check("comb start last", wvm_comb_last_output(), 2750);

  // N = 7 constant is 3 parts in 2^20 high
  wvm_comb_reset();
  int y = 0;
  for (int n = 0; n < 7; n++) y = wvm_comb_step(262143, 7, 0);
  check("comb N7 largest", y, 262144);

  // constant input settles to itself within N tokens
  unsigned seed = 11;
  int wrong = 0;
  for (int trial = 0; trial < 400; trial++) {
    seed = seed * 1103515245u + 12345u;
    int count = 1 + (int)((seed >> 16) % 8);
    int ontime = (int)((seed >> 3) % 131072);
    wvm_comb_step(wvm_comb_last_output(), count, 0);
    for (int n = 0; n < count; n++) y = wvm_comb_step(ontime, count, 0);
    wrong += y != ontime;
  }
  check("comb settles", wrong, 0);
}


// DITHER
static void test_dither(void) {
  wvm_dither_reset();
  check("dither whole taps", wvm_dither_step(0, 5 << 4), 5);
  check("dither 1/2 first", wvm_dither_step(1, (7 << 4) | 8), 7);
  check("dither 1/2 second", wvm_dither_step(1, (7 << 4) | 8), 8);
  check("dither 1/2 third", wvm_dither_step(1, (7 << 4) | 8), 7);
  check("dither state after three halves", wvm_dither_state(1), 8);
  check("dither phases apart", wvm_dither_step(2, (7 << 4) | 8), 7);
  wvm_dither_step(3, 511);
  check("dither code limit", wvm_dither_step(3, 511), 31);
  wvm_dither_reset();
  check("dither 30 no carry", wvm_dither_step(4, (30 << 4) | 15), 30);
  check("dither 30 plus carry", wvm_dither_step(4, (30 << 4) | 15), 31);

  // carries in every 16 steps equal the fraction
  int wrong = 0;
  for (int fraction = 0; fraction < 16; fraction++) {
    wvm_dither_reset();
    for (int n = 0; n < 5; n++) wvm_dither_step(6, (3 << 4) | (n * 5 % 16));
    for (int window = 0; window < 3; window++) {
      int carries = 0;
      for (int n = 0; n < 16; n++) carries += wvm_dither_step(6, (3 << 4) | fraction) - 3;
      wrong += carries != fraction;
    }
  }
  check("dither carries", wrong, 0);
}


// DISTRIBUTOR
static int plan_state[8];
static int plan_tick[8];
static int plan_late[8];
static int plan_taps[8];
static int plan_saturated;
static int plan_error;
static const int no_trim[8];

static int plan_switching(int command, int count, int sublen, int switching, int restart, const int *trim) {
  return wvm_dist_step(command, count, sublen, switching, restart, trim, plan_state, plan_tick, plan_late,
                       plan_taps, &plan_saturated, &plan_error);
}

static int plan(int command, int count, int sublen, const int *trim) {
  return plan_switching(command, count, sublen, 1, 0, trim);
}

static void check_states(const char *what, const char *want) {
  char got[9];
  for (int n = 0; n < 8; n++) got[n] = "0+M-"[plan_state[n] & 3];
  got[8] = 0;
  checks++;
  for (int n = 0; n < 8; n++) {
    if (got[n] != want[n]) {
      failures++;
      printf("FAIL %s: states %s, want %s\n", what, got, want);
      return;
    }
  }
}

// One Mod off edge and the amount it delivers
static void check_edge(const char *what, int phase, int tick, int late, int taps, int ontime) {
  char name[96];
  snprintf(name, sizeof name, "%s tick", what);
  check(name, plan_tick[phase], tick);
  snprintf(name, sizeof name, "%s late", what);
  check(name, plan_late[phase], late);
  snprintf(name, sizeof name, "%s taps", what);
  check(name, plan_taps[phase], taps);
  snprintf(name, sizeof name, "%s ontime", what);
  check(name, wvm_dist_ontime(phase), ontime);
}

// Starts a chain on phase 0 at N = 2, S = 32 with the given late bit
static void chain_start(int scale, int late) {
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, scale);
  plan(late ? 16684 : 16384, 2, 32, no_trim);
}

// Rows of the fine fraction table, at N = 2 and S = 32 unless stated, where
// the last position has cap 14848. At 56 taps per tick x(f) = 1.75 f and
// w(f) = 1.75 (f - 512) + 496 before rounding.
static void test_dist_fine(void) {
  static const int no_high[8];
  int trim[8] = {0};

  // newest phases choose their own late bit
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 57344);
  check("fine newest early", plan(4700, 2, 32, no_trim), 0);
  check_edge("fine newest early", 0, 9, 0, 161, 4700);
  check("fine newest late", plan(5000, 2, 32, no_trim), 0);
  check_edge("fine newest late", 1, 10, 1, 286, 5000);

  // A late chain start has f = 300. A chain end of 5 ticks and 8 has
  // w(8) = round(-882) + 496 = -386 and is rounded down to 5 ticks.
  chain_start(57344, 1);
  check_states("fine chain start states", "+0------");
  check("fine chain start late", plan_late[0], 1);
  check("fine small fraction", plan(18952, 2, 32, no_trim), 8);
  check_states("fine small fraction states", "M+------");
  check_edge("fine small fraction", 0, 5, 1, 496, 2560);

  chain_start(57344, 1);
  check("fine late reach", plan(18220, 2, 32, no_trim), 0);
  check_edge("fine late reach", 0, 4, 1, 125, 1836);

  // x(100) = 175 and w(100) = -225, rounded down to 6 ticks
  chain_start(57344, 1);
  check("fine round down", plan(19556, 2, 32, no_trim), 100);
  check_edge("fine round down", 0, 6, 1, 496, 3072);

  // x(400) = 700, rounded up to 5 ticks
  chain_start(57344, 0);
  check("fine round up", plan(18832, 2, 32, no_trim), -112);
  check_edge("fine round up", 0, 5, 0, 0, 2560);

  // Last tick below the cap in a chain. 14500 from a late start, f = 164:
  // x = 287 and w(164) = round(-609) + 496 = -113, rounded down to 28 ticks.
  // The cap itself from a late start ends at 29 = S - min_off with 496 taps,
  // so phase 0, newest in the next plan, starts late: 4700 has f = 92 with
  // x = 161 and w(92) = round(-735) + 496 = -239, rounded down to 9 ticks.
  // 14800 from an early start, x(464) = 812, rounds up to the cap.
  chain_start(57344, 1);
  check("fine last tick late", plan(30884, 2, 32, no_trim), 164);
  check_edge("fine last tick late", 0, 28, 1, 496, 14336);
  chain_start(57344, 1);
  check("fine cap late", plan(31232, 2, 32, no_trim), 0);
  check_edge("fine cap late", 0, 29, 1, 496, 14848);
  check("fine started late", plan(4700, 2, 32, no_trim), 92);
  check_edge("fine started late", 0, 9, 1, 496, 4608);
  chain_start(57344, 0);
  check("fine last tick early", plan(31184, 2, 32, no_trim), -48);
  check_edge("fine last tick early", 0, 29, 0, 0, 14848);

  // N = 1, S = 64 and cap 31232. 31000 has f = 280 and w(280) = round(-406)
  // + 496 = 90 at tick 61 = S - min_off, and 31120 has f = 400 and w = 300,
  // so the phase starts its next pulse late. 29800 then has f = 104 with
  // x = 182 and w(104) = round(-714) + 496 = -218, rounded down to 58 ticks,
  // and 30000 chooses late for f = 304, w(304) = 132.
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 57344);
  check("fine N1 last tick", plan(31000, 1, 64, no_trim), 0);
  check_edge("fine N1 last tick", 0, 61, 1, 90, 31000);
  check("fine N1 last tick high", plan(31120, 1, 64, no_trim), 0);
  check_edge("fine N1 last tick high", 0, 61, 1, 300, 31120);
  check("fine N1 started late", plan(29800, 1, 64, no_trim), 104);
  check_edge("fine N1 started late", 0, 58, 1, 496, 29696);
  check("fine N1 below last tick", plan(30000, 1, 64, no_trim), 0);
  check_edge("fine N1 below last tick", 0, 59, 1, 132, 30000);

  // 33.6 taps per tick, x(200) = 210 and w(300) = floor(-222.6 + 0.5) + 496 = 273
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 34406);
  check("fine slow newest early", plan(4808, 2, 32, no_trim), 0);
  check_edge("fine slow newest early", 0, 9, 0, 210, 4808);
  check("fine slow newest late", plan(4908, 2, 32, no_trim), 0);
  check_edge("fine slow newest late", 1, 10, 1, 273, 4908);

  // x(472) = floor(495.59 + 0.5) = 496 is reached, x(473) = 497 is not,
  // because 31 taps and a dither carry would need code 32
  chain_start(34406, 0);
  check("fine slow reach", plan(18904, 2, 32, no_trim), 0);
  check_edge("fine slow reach", 0, 4, 0, 496, 2520);
  chain_start(34406, 0);
  check("fine slow beyond reach", plan(18905, 2, 32, no_trim), -39);
  check_edge("fine slow beyond reach", 0, 5, 0, 0, 2560);
  chain_start(34406, 0);
  check("fine slow round up", plan(18920, 2, 32, no_trim), -24);
  check_edge("fine slow round up", 0, 5, 0, 0, 2560);

  // From a late start w(14) = floor(-522.89 + 0.5) + 496 = -27 and w(15) =
  // -26 round down, w(40) = floor(-495.6 + 0.5) + 496 = 0 and w(39) = -1
  chain_start(34406, 1);
  check("fine slow small fraction", plan(17422, 2, 32, no_trim), 14);
  check_edge("fine slow small fraction", 0, 2, 1, 496, 1024);
  chain_start(34406, 1);
  check("fine slow round down", plan(17423, 2, 32, no_trim), 15);
  check_edge("fine slow round down", 0, 2, 1, 496, 1024);
  chain_start(34406, 1);
  check("fine slow reach w zero", plan(17448, 2, 32, no_trim), 0);
  check_edge("fine slow reach w zero", 0, 3, 1, 0, 1064);
  chain_start(34406, 1);
  check("fine slow w below zero", plan(17447, 2, 32, no_trim), 39);
  check_edge("fine slow w below zero", 0, 2, 1, 496, 1024);

  // A newest On guesses from the fractions of c and its trim. 400 alone is
  // late, and 400 + 200 wraps to 88, which is early.
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 57344);
  plan(16784, 2, 32, no_trim);
  check("fine guess late", plan_late[0], 1);
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 57344);
  trim[0] = 200;
  plan(16784, 2, 32, trim);
  check("fine guess wraps", plan_late[0], 0);

  // A forced on edge has code 0, so its chain ends early. The late bit of a
  // forced On says that the loop plan was On.
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 57344);
  wvm_dist_force(1, 0, no_high);
  check("fine forced", plan(16684, 2, 32, no_trim), 0);
  check_states("fine forced states", "+0------");
  check_edge("fine forced", 0, 0, 1, 0, 0);
  check("fine after forced", plan(19556, 2, 32, no_trim), 0);
  check_edge("fine after forced", 0, 6, 0, 175, 3172);

  // the loop's Mod end of a forced On is its whole tick before any rounding
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 57344);
  wvm_dist_force(1, 0, no_high);
  plan(5000, 2, 32, no_trim);
  check_edge("fine forced loop end", 0, 9, 0, 0, 0);
}

static void test_dist_directed(void) {
  int trim[8] = {0};

  // N = 2 at P = 64, S = 32 ticks (16384 fine), 42 taps per tick
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 42 << 10);
  check("dist newest", plan(5000, 2, 32, no_trim), 0);
  check_states("dist newest states", "M0------");
  // f = 392 starts late, w(392) = floor(-157.5 + 0.5) + 496 = 339
  check("dist newest tick", plan_tick[0], 10);
  check("dist newest late", plan_late[0], 1);
  check("dist newest taps", plan_taps[0], 339);
  check("dist newest ontime", wvm_dist_ontime(0), 5000);
  check("dist pointer", wvm_dist_firing_pointer(), 1);

  check("dist full subcycle", plan(20000, 2, 32, no_trim), 3616);
  check_states("dist full states", "0+------");
  check("dist full taps zero", plan_taps[1] + plan_tick[1] + plan_late[1], 0);

  check("dist chain", plan(20000, 2, 32, no_trim), 0);
  check_states("dist chain states", "+M------");
  check("dist chain tick", plan_tick[1], 7);
  check("dist chain early", plan_late[1], 0);
  check("dist chain taps", plan_taps[1], 42);

  check("dist chain cap", plan(40000, 2, 32, no_trim), 8768);
  check_states("dist chain cap states", "M+------");
  check("dist cap tick", plan_tick[0], 29);
  check("dist cap taps", plan_taps[0], 0);
  check("dist cap not saturated", plan_saturated, 0);

  // pulse below the minimum on time stays in the residue and keeps the pointer
  check("dist skip", plan(1000, 2, 32, no_trim), 1000);
  check_states("dist skip states", "00------");
  check("dist skip pointer", wvm_dist_firing_pointer(), 0);
  check("dist after skip", plan(2000, 2, 32, no_trim), 0);
  check_states("dist after skip states", "M0------");
  check("dist after skip pointer", wvm_dist_firing_pointer(), 1);
  check("dist after skip tick", plan_tick[0], 4);
  check("dist after skip taps", plan_taps[0], 433);
  check("dist no pulse", plan(0, 2, 32, no_trim), 0);
  check("dist no pulse pointer", wvm_dist_firing_pointer(), 1);

  // balance trim on the modulated phase, clipped to the minimum on time and the subcycle
  trim[1] = -1000;
  check("dist trim low clip", plan(2000, 2, 32, trim), 464);
  check("dist trim low ontime", wvm_dist_ontime(1), 1536);
  trim[0] = 0x7FFFF;  // 19-bit pattern of -1
  check("dist trim sign", plan(3000, 2, 32, trim), 1);
  trim[1] = 20000;
  check("dist trim high clip", plan(16000, 2, 32, trim), -383);
  check_states("dist trim high states", "0M------");
  check("dist trim high tick at S", plan_tick[1], 32);
  check("dist trim high taps", plan_taps[1], 495);
  trim[0] = 500;
  trim[1] = 0;
  check("dist chain broken by Mod", plan(20000, 2, 32, trim), 3616);
  check_states("dist chain broken states", "+0------");
  check("dist trim on chain", plan(20000, 2, 32, trim), -500);
  check_states("dist trim on chain states", "M+------");
  check("dist trim chain ontime", wvm_dist_ontime(0), 4116);
  trim[0] = 20000;
  plan(16384, 2, 32, no_trim);
  check("dist trim chain cap", plan(30000, 2, 32, trim), 30000 - 16384 - 14848);

  // one phase: cap at the minimum off time, residue bound and error
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 42 << 10);
  check("dist N1 cap", plan(32768, 1, 64, no_trim), 1536);
  check_states("dist N1 cap states", "M-------");
  check("dist N1 pointer", wvm_dist_firing_pointer(), 0);
  plan(50000, 1, 64, no_trim);
  check("dist N1 not saturated", plan_saturated, 0);
  check("dist N1 no error", plan_error + wvm_dist_error_count(), 0);
  check("dist bound high", plan(200000, 1, 64, no_trim), 131072);
  check("dist bound saturated", plan_saturated, 1);
  check("dist bound error", plan_error, 1);
  check("dist bound count", wvm_dist_error_count(), 1);
  check("dist bound low", plan(-150000, 1, 64, no_trim), -131072);
  check("dist bound low count", wvm_dist_error_count(), 2);
  plan(100, 1, 64, no_trim);
  check("dist error per plan", plan_error, 0);
  check("dist error count kept", wvm_dist_error_count(), 2);

  // stopped switching clears residue and pointer
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 42 << 10);
  plan(5000, 4, 16, no_trim);
  plan(20000, 4, 16, no_trim);
  check("dist stop", plan_switching(20000, 4, 16, 0, 0, no_trim), 0);
  check_states("dist stop states", "0000----");
  check("dist stop pointer", wvm_dist_firing_pointer(), 0);
  check("dist restart", plan_switching(20000, 4, 16, 1, 1, no_trim), 11808);
  check_states("dist restart states", "+000----");
  check("dist restart pointer", wvm_dist_firing_pointer(), 1);

  // full N: the last position keeps the minimum off time
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 42 << 10);
  plan(16384, 2, 32, no_trim);
  check("dist full N", plan(32768, 2, 32, no_trim), 1536);
  check_states("dist full N states", "M+------");
  check("dist full N last", wvm_dist_ontime(0), 14848);

  // N falls with the newest phase in mid-chain: it waits one subcycle
  wvm_dist_reset();
  wvm_dist_config(3, 3, 64, 42 << 10);
  plan(10752, 3, 21, no_trim);
  // The chain end x(392) = 515 rounds up to 5120, and the N = 2 chain end
  // from a late on edge rounds 3616 down to 3584 (w(32) = -134).
  check("dist N3 chain", plan(15752, 3, 21, no_trim), -120);
  check_states("dist N3 chain states", "M+0-----");
  check("dist N3 chain ontime", wvm_dist_ontime(0), 5120);
  check("dist N3 to 2", plan(20000, 2, 32, no_trim), 16416);
  check_states("dist N3 to 2 states", "0M------");
  check("dist N3 to 2 pointer", wvm_dist_firing_pointer(), 0);
  check("dist N3 to 2 saturated", plan_saturated, 1);
  check("dist N3 to 2 tick", plan_tick[1], 7);
  check("dist N3 to 2 taps", plan_taps[1], 496);
  check("dist N2 after wait", plan(16384, 2, 32, no_trim), 0);
  check_states("dist N2 after wait states", "+0------");

  // N grows: added phases fire after the present rotation. Each newest On
  // takes the late bit of its phase's latest chain end: 1 for phase 0, whose
  // end at f = 392 rounded up, and 0 for phase 1, whose end had f = 32. Both
  // chain ends of 1808 (f = 272) are then exact, w(272) = round(-315) + 496
  // = 181 from the late start and x(272) = 357 from the early one.
  check("dist N2 to 4", plan(10000, 4, 16, no_trim), 0);
  check_states("dist N2 to 4 states", "M+00----");
  check("dist N2 to 4 pointer", wvm_dist_firing_pointer(), 2);
  check("dist N2 to 4 late", plan_late[0], 1);
  check("dist N2 to 4 taps", plan_taps[0] + 1000 * plan_tick[0], 4181);
  check("dist N2 to 4 newest early", plan_late[1], 0);
  check("dist N4 next", plan(10000, 4, 16, no_trim), 0);
  check_states("dist N4 next states", "0M+0----");
  check("dist N4 next early", plan_late[1], 0);
  check("dist N4 next taps", plan_taps[1] + 1000 * plan_tick[1], 3357);

  // switching low never reports the bound
  check("dist stopped", wvm_dist_step(2000000, 3, 21, 0, 0, no_trim, plan_state, plan_tick, plan_late,
                                      plan_taps, &plan_saturated, &plan_error), 0);
  check("dist stopped flags", plan_error + plan_saturated, 0);
  check_states("dist stopped states", "000-----");
}


// A newest phase less than P after its latest on edge is passed over
static void test_dist_age(void) {
  static const int no_high[8];

  // N 4 to 2 at P = 128, one subcycle after phase 0 fired
  wvm_dist_reset();
  wvm_dist_config(3, 3, 128, 42 << 10);
  check("dist age N4 first", plan(6000, 4, 32, no_trim), 0);
  check_states("dist age N4 first states", "M000----");
  check("dist age N4 second", plan(6000, 4, 32, no_trim), 0);
  check("dist age N4 to 2 passed over", plan(6000, 2, 64, no_trim), 6000);
  check_states("dist age N4 to 2 states", "00------");
  check("dist age N4 to 2 pointer", wvm_dist_firing_pointer(), 0);
  check("dist age N2 fires at P", plan(12000, 2, 64, no_trim), 0);
  check_states("dist age N2 fires states", "M0------");
  check("dist age N2 ontime", wvm_dist_ontime(0), 12000);
  check("dist age N2 pointer", wvm_dist_firing_pointer(), 1);

  // several subcycles in a row until the age reaches P
  wvm_dist_reset();
  wvm_dist_config(3, 3, 128, 42 << 10);
  for (int k = 0; k < 4; k++) plan(6000, 8, 16, no_trim);
  check("dist age N8 to 3 first", plan(6000, 3, 42, no_trim), 6000);
  check_states("dist age N8 to 3 first states", "000-----");
  check("dist age N8 to 3 second", plan(12000, 3, 43, no_trim), 12000);
  check("dist age N8 to 3 pointer held", wvm_dist_firing_pointer(), 0);
  check("dist age N8 to 3 fires", plan(18000, 3, 43, no_trim), 0);
  check_states("dist age N8 to 3 fires states", "M00-----");
  check("dist age N8 to 3 pointer", wvm_dist_firing_pointer(), 1);

  // a restart and a stop clear the ages
  wvm_dist_reset();
  wvm_dist_config(3, 3, 128, 42 << 10);
  plan(6000, 4, 32, no_trim);
  check("dist age restart", plan_switching(6000, 2, 64, 1, 1, no_trim), 0);
  check_states("dist age restart states", "M0------");
  plan(6000, 4, 32, no_trim);
  plan_switching(6000, 4, 32, 0, 0, no_trim);
  check("dist age after stop", plan(6000, 4, 32, no_trim), 0);
  check_states("dist age after stop states", "M000----");

  // a forced On of the newest phase counts as its on edge
  wvm_dist_reset();
  wvm_dist_config(3, 3, 128, 42 << 10);
  wvm_dist_force(1, 0, no_high);
  plan(6000, 4, 32, no_trim);
  check_states("dist age forced states", "+000----");
  check("dist age after forced", plan(6000, 2, 64, no_trim), 0);
  check_states("dist age after forced states", "0M------");
  check("dist age forced passed over", plan(6000, 2, 64, no_trim), 6000);
  check_states("dist age forced passed over states", "00------");

  // the age term never acts on a forced step
  wvm_dist_reset();
  wvm_dist_config(3, 3, 128, 42 << 10);
  plan(6000, 4, 32, no_trim);
  plan(6000, 4, 32, no_trim);
  wvm_dist_force(1, 0, no_high);
  plan(6000, 2, 64, no_trim);
  check_states("dist age forced newest", "+0------");
  check("dist age forced loop end", plan_tick[0], 11);
}

static unsigned draw(unsigned *seed, unsigned range) {
  *seed = *seed * 1103515245u + 12345u;
  return (*seed >> 8) % range;
}

static int sublen(int period, int count, int subcycle) {
  return (subcycle + 1) * period / count - subcycle * period / count;
}

// Comb and distributor in a loop with random commands, trims and N changes.
// Every comb output must come out as on-time or stay in the residue.
static void test_dist_random(void) {
  unsigned seed = 5;
  int trim[8];
  int prev_state[8];
  int breaks = 0;
  int mods = 0;
  int restarts = 0;
  long long commanded = 0;
  long long delivered = 0;
  long long dropped = 0;
  long long now = 0;
  long long last_on[8];
  int close_edges = 0;
  int on_code[8] = {0};
  int misplaced = 0;
  long long scale = 42 << 10;

  wvm_comb_reset();
  wvm_dist_reset();
  wvm_dist_config(3, 4, 100, 42 << 10);
  for (int n = 0; n < 8; n++) last_on[n] = -1000;
  for (int n = 0; n < 8; n++) prev_state[n] = 0;
  int count = 3;
  int residue = 0;
  int tokens = 0;
  int reported = 0;
  for (int period = 0; period < 4000; period++) {
    if (draw(&seed, 8) == 0) count = 1 + (int)draw(&seed, 8);
    int level = (int)draw(&seed, 100 * 512 - 5 * 512);
    if (draw(&seed, 4) == 0) {
      scale = 32256 + draw(&seed, 65536 - 32256);
      wvm_dist_config(3, 4, 100, (int)scale);
    }
    for (int k = 0; k < count; k++) {
      int s = sublen(100, count, k);
      int ontime = level + (int)draw(&seed, 2049) - 1024;
      int switching = draw(&seed, 200) != 0;
      int restart = draw(&seed, 100) == 0;
      for (int n = 0; n < 8; n++) trim[n] = draw(&seed, 4) ? 0 : (int)draw(&seed, 4001) - 2000;

      // A restart or a stopped token drops the old residue.
      int fp = wvm_dist_firing_pointer();
      if (restart || !switching) {
        dropped += residue;
        residue = 0;
        fp = 0;
        restarts++;
        for (int n = 0; n < 8; n++) {
          prev_state[n] = 0;
          last_on[n] = -1000;
        }
      }
      fp = fp < count ? fp : 0;
      int command = wvm_comb_step(ontime < 0 ? 0 : ontime, count, residue);
      commanded += command - residue;
      residue = plan_switching(command, count, s, switching, restart, trim);
      tokens++;

      long long sum = 0;
      int mod_phases = 0;
      for (int n = 0; n < 8; n++) {
        int a = wvm_dist_ontime(n);
        int position = n < count ? (fp - n + count) % count : -1;
        sum += a;
        mod_phases += plan_state[n] == 2;
        if (n >= count) breaks += plan_state[n] != 3 || a != 0;
        else if (position > 0 && a != 0) breaks += prev_state[n] != 1;
        if (position == 0 && a != 0 && prev_state[n] != 1) {
          breaks += a < 3 * 512;
          on_code[n] = plan_late[n] ? 496 : 0;
          close_edges += now - last_on[n] < 100;
          last_on[n] = now;
        }
        if (position == count - 1) breaks += a > s * 512 - 4 * 512;
        // A Mod rounded up to the whole subcycle ends at the next start.
        if (plan_state[n] == 1) breaks += a != s * 512;
        if (plan_state[n] == 2) breaks += a > s * 512 || (a == s * 512 && plan_tick[n] != s);

        // The off edge lies a after the subcycle start, counted from the on
        // edge's code, to half a 1/16 tap, both sides times the scale.
        if (plan_state[n] == 2) {
          long long placed = (long long)plan_tick[n] * 512 * scale + (plan_taps[n] - on_code[n]) * 32768LL;
          long long error = placed - a * scale;
          misplaced += error > 16384 || error < -16384;
        }
        // A Mod rounded down to nothing ends at the start, 31 taps after a late chain.
        if (plan_state[n] == 0) breaks += a != 0;
        if (plan_state[n] == 2) breaks += a == 0 && (plan_tick[n] != 0 || plan_taps[n] != 496);
        prev_state[n] = plan_state[n];
      }
      if (!switching) {
        breaks += sum != 0 || residue != 0;
        dropped += command;
      }
      now += s;
      mods += mod_phases;
      breaks += mod_phases > 1;
      delivered += sum;
      breaks += switching && command - sum != residue;
      if (breaks && !reported) {
        reported = 1;
        printf("dist random: first broken rule at token %d, N %d, pointer %d\n", tokens, count, fp);
      }
    }
  }
  check("dist random rules", breaks, 0);
  check("dist random off edges placed", misplaced, 0);
  check("dist random on edges a period apart", close_edges, 0);
  check("dist random conservation", commanded, delivered + residue + dropped);
  check("dist random no residue error", wvm_dist_error_count(), 0);
  printf("dist random: %d tokens, %d Mod plans, %d restarts\n", tokens, mods, restarts);
  check("dist random tokens", tokens > 8000 && mods > 4000 && restarts > 50, 1);

  // Light load at N = 8: skipped pulses rotate the slots, so every phase fires in turn.
  int fired[8] = {0};
  int short_pulses = 0;
  wvm_comb_reset();
  wvm_dist_reset();
  wvm_dist_config(4, 3, 64, 42 << 10);
  residue = 0;
  for (int token = 0; token < 8 * 500; token++) {
    int command = wvm_comb_step(1638, 8, residue);
    residue = plan(command, 8, 8, no_trim);
    for (int n = 0; n < 8; n++) {
      fired[n] += plan_state[n] == 2;
      short_pulses += plan_state[n] == 2 && wvm_dist_ontime(n) < 2048;
    }
  }
  int least = fired[0];
  int most = fired[0];
  for (int n = 1; n < 8; n++) {
    least = fired[n] < least ? fired[n] : least;
    most = fired[n] > most ? fired[n] : most;
  }
  check("dist rotation every phase fires", least > 0, 1);
  check("dist rotation even", most - least <= 1, 1);
  check("dist rotation no short pulse", short_pulses, 0);
}

// PHASE MANAGER
static void test_phase(void) {
  wvm_phase_reset();
  wvm_phase_config(1, 1, 3, 2, 8);
  wvm_phase_thresholds(1, 800, 300);  // N = 2
  wvm_phase_thresholds(2, 2000, 600);  // N = 3
  wvm_phase_stopped(2);
  check("phase target from count", wvm_phase_target(), 2);

  // f moves by a quarter of the distance each period
  check("phase first update", wvm_phase_period(1000, 2, 1), 2);
  check("phase level quarter", wvm_phase_level(), 250);
  wvm_phase_period(1000, 2, 1);
  check("phase level second", wvm_phase_level(), 437);

  // level 578 then 683: inside the band, no decision
  check("phase inside band", wvm_phase_period(1000, 2, 1), 2);
  check("phase inside band again", wvm_phase_period(1000, 2, 1), 2);

  // above ADD1 from 801 on: the third consecutive start decides
  for (int k = 0; k < 3; k++) wvm_phase_period(4000, 2, 1);
  check("phase level high", wvm_phase_level() > 800, 1);
  wvm_phase_stopped(2);
  for (int k = 0; k < 2; k++) wvm_phase_period(4000, 2, 1);
  check("phase level after two", wvm_phase_level(), 1750);
  check("phase dwell not reached", wvm_phase_target(), 2);
  check("phase add after dwell", wvm_phase_period(4000, 2, 1), 3);
  check("phase waits for N", wvm_phase_period(4000, 2, 1), 3);

  // down at N = 3 after the dwell, one step at a time
  for (int k = 0; k < 40; k++) wvm_phase_period(0, 3, 1);
  check("phase shed by one", wvm_phase_target(), 2);

  // no decision during soft start, however long the level stays low
  for (int k = 0; k < 40; k++) wvm_phase_period(0, 2, 0);
  check("phase none in soft start", wvm_phase_target(), 2);

  // a restart takes every populated phase
  wvm_phase_restart();
  check("phase restart", wvm_phase_target(), 8);

  // forced plans keep the residue and move the pointer
  {
    int trim[8] = {0}, high[8] = {0, 0, 1, 0, 0, 0, 0, 0};
    int st[8], tick[8], fall[8], taps[8], sat, err;
    wvm_dist_reset();
    wvm_dist_config(3, 3, 64, 43008);
    int r0 = wvm_dist_step(3000, 4, 16, 1, 1, trim, st, tick, fall, taps, &sat, &err);
    int fp = wvm_dist_firing_pointer();
    wvm_dist_force(1, 0, high);
    int r1 = wvm_dist_step(99999, 4, 16, 1, 0, trim, st, tick, fall, taps, &sat, &err);
    check("forced residue kept", r1, r0);
    check("forced pointer moves", wvm_dist_firing_pointer(), (fp + 1) % 4);
    check("forced newest on", st[fp], 1);
    check("forced high on", st[2], 1);
    check("forced other off", st[(fp + 1) % 4 == 2 ? 3 : (fp + 1) % 4], 0);
    wvm_dist_force(0, 1, high);
    wvm_dist_step(99999, 4, 16, 1, 0, trim, st, tick, fall, taps, &sat, &err);
    check("force-off all off", st[0] + st[1] + st[2] + st[3], 0);
    check("force-off shed tri", st[5], 3);
  }

  // light-load average at 12 V and 0.8 V over 256 ticks with a 390 tap: 10
  // ticks sampled at the midpoint, 11 ticks sampled half a tick late, and 10
  // ticks from a late on edge with code 16. The last has ton8 = 80 + 3 - 6 =
  // 77 and ratio 9240, and its fraction 1560 and on delay 3023 reach a tick,
  // so m = 6, scale = 1261568 / 168 = 7509 and mid = 180. With a 1024 tap
  // and code 20 on time, ton8 = 83, ratio 9960 and the fraction 5120 alone
  // reach a tick, so m = 6, scale = 1359872 / 192 = 7082, mid = 195 and
  // avg = (195 * 7082 + 4096) >> 13 = 169.
  check("light average", wvm_light_average(320, 10, 0, 0, 390, 0, 256, 3000, 0, 25600), 188);
  check("light average late sample", wvm_light_average(320, 11, 0, 0, 390, 0, 256, 3000, 0, 25600),
        189);
  check("light average code", wvm_light_average(320, 10, 1, 16, 390, 0, 256, 3000, 0, 25600), 165);
  check("light average code on time",
        wvm_light_average(320, 10, 0, 20, 1024, 0, 256, 3000, 0, 25600), 169);
  check("light average on", wvm_light_average(320, 0, 0, 0, 390, 1, 256, 3000, 0, 25600), 320);
  check("light average negative", wvm_light_average(-5, 10, 1, 0, 390, 0, 256, 3000, 0, 25600), 0);
  check("light average ratio one", wvm_light_average(320, 200, 0, 0, 390, 0, 10, 3000, 0, 25600), 320);
  // 320 * 10 * (12 + 0.7) / ((0.8 + 0.7) * 256) = 105.8
  check("light average diode drop", wvm_light_average(320, 10, 0, 0, 390, 0, 256, 3000, 175, 25600),
        106);

  // resume on-time: 0.8 V from 12 V is 2184.5 fine LSB at P = 64 and
  // 8738.1 at P = 256
  check("light resume p64", wvm_light_resume(25600, 3000, 64), 2184);
  check("light resume p256", wvm_light_resume(25600, 3000, 256), 8738);
  check("light resume vin zero", wvm_light_resume(25600, 0, 64), 0);
  check("light resume saturates", wvm_light_resume(65535, 1, 511), 262143);
  check("light resume 1.2 V from 10.8 V", wvm_light_resume(38400, 2700, 100), 5688);
}

int main(void) {
  test_vtrim();
  test_phase();
  test_itrim();
  test_comp();
  test_comp_settled();
  test_comb();
  test_dither();
  test_dist_directed();
  test_dist_fine();
  test_dist_age();
  test_dist_random();

  printf("%d checks, %d failed\n", checks, failures);
  if (checks == 0) {
    printf("RESULT FAIL no checks ran\n");
  } else if (failures) {
    printf("RESULT FAIL %d of %d checks\n", failures, checks);
  } else {
    printf("RESULT PASS\n");
  }
  return failures || !checks;
}
