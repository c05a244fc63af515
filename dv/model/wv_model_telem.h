// Telemetry reference model, called from the top-level testbench over DPI.
#ifndef WV_MODEL_TELEM_H
#define WV_MODEL_TELEM_H

#ifdef __cplusplus
extern "C" {
#endif

// Interrupt pulses returned by a sample, IRQ_STATUS bit minus 24
enum {
  WVM_TELEM_AVG_READY = 1 << 0,
  WVM_TELEM_VOUT_HIGH = 1 << 1,
  WVM_TELEM_VOUT_LOW = 1 << 2,
  WVM_TELEM_IOUT_HIGH = 1 << 3,
  WVM_TELEM_POUT_HIGH = 1 << 4
};

// Readings
enum {
  WVM_TELEM_VOUT_AVG,
  WVM_TELEM_IOUT_AVG,
  WVM_TELEM_POUT_AVG,
  WVM_TELEM_AVG_BLOCKS,
  WVM_TELEM_VOUT_PEAK,
  WVM_TELEM_VOUT_MIN,
  WVM_TELEM_IOUT_PEAK,
  WVM_TELEM_IOUT_MIN,
  WVM_TELEM_POUT_PEAK,
  WVM_TELEM_POUT_MIN,
  WVM_TELEM_ENERGY_LO,
  WVM_TELEM_ENERGY_HI,
  WVM_TELEM_ENERGY_WRAP,
  WVM_TELEM_AVG_VALID,
  WVM_TELEM_BLOCK_SAMPLES
};

// Every call acts on the selected instance (0 to 7), so one bench can run
// several models side by side.
void wvm_telem_select(int instance);
void wvm_telem_reset(void);
// Write of TELEM_CTRL.AVG_LOG2; a change discards the block in progress.
void wvm_telem_avg_log2(int value);
void wvm_telem_levels(int vout_high, int vout_low, int iout, int pout);
// p of one trimmed V and total current
int wvm_telem_power(int volt, int current);
// One sample, with a CLEAR_PEAKS that meets it. Returns the interrupt pulses.
int wvm_telem_sample(int volt, int current, int clear_peaks);
// The same, with add_to_sums low for a sample that meets an AVG_LOG2 change
// and is discarded with its block
int wvm_telem_sample_sums(int volt, int current, int clear_peaks, int add_to_sums);
void wvm_telem_clear_peaks(void);
// One clock of the energy accumulator. Returns 1 when the addition wrapped.
int wvm_telem_energy_clock(int switching, int clear, int snapshot);
void wvm_telem_energy_preset(long long value);
// The latest p that the accumulator adds
void wvm_telem_latest_power(int p);
int wvm_telem_latest(void);
int wvm_telem_read(int which);
long long wvm_telem_energy(void);

#ifdef __cplusplus
}
#endif

#endif
