/* Register map taken from the software header */
#include "../../../sw/jd_demod_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_RW1C = 2, ACCESS_CTRL = 3 };

typedef struct {
  unsigned address;
  int access;
  unsigned reset;
  unsigned writable;
} map_entry_t;

static const map_entry_t global_map[] = {
    {JD_DEMOD_ID, ACCESS_RO, JD_DEMOD_ID_VALUE, 0u},
    {JD_DEMOD_CAPABILITY, ACCESS_RO, JD_DEMOD_CAPABILITY_RESET, 0u},
    {JD_DEMOD_IRQ_STATUS, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_IRQ_ENABLE, ACCESS_RW, 0u, JD_DEMOD_IRQ_ENABLE_ON},
    {JD_DEMOD_IRQ_CHANNEL_LO, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_IRQ_CHANNEL_HI, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_DISCARD_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_INPUT_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_OUTPUT_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_CORRECTION_COUNT(0), ACCESS_RO, 0u, 0u},
    {JD_DEMOD_CORRECTION_COUNT(63), ACCESS_RO, 0u, 0u},
    {JD_DEMOD_IQ_COEFF(0), ACCESS_RO, 0u, 0u},
    {JD_DEMOD_IQ_COEFF(63), ACCESS_RO, 0u, 0u},
};

static const map_entry_t channel_map[] = {
    {JD_DEMOD_CTRL, ACCESS_CTRL, 0u, JD_DEMOD_CTRL_ENABLE | JD_DEMOD_CTRL_LOOP_HOLD},
    {JD_DEMOD_CFG_MODE, ACCESS_RW, JD_DEMOD_CFG_MODE_RESET,
     JD_DEMOD_MODE_CONSTELLATION_MASK | JD_DEMOD_MODE_DETECTOR_MASK | JD_DEMOD_MODE_HIERARCHICAL |
         JD_DEMOD_MODE_MISS_LIMIT_MASK | JD_DEMOD_MODE_FREQ_BLOCKS_MASK |
         JD_DEMOD_MODE_GAIN_FREEZE | JD_DEMOD_MODE_IQ_ENABLE | JD_DEMOD_MODE_IQ_HOLD |
         JD_DEMOD_MODE_IQ_RATE_MASK},
    {JD_DEMOD_CFG_PHASE_LOOP, ACCESS_RW, JD_DEMOD_CFG_PHASE_LOOP_RESET, 0xFFFFu},
    {JD_DEMOD_CFG_TIMING_LOOP, ACCESS_RW, JD_DEMOD_CFG_TIMING_LOOP_RESET, 0xFFFFu},
    {JD_DEMOD_CFG_GAIN, ACCESS_RW, JD_DEMOD_CFG_GAIN_RESET,
     JD_DEMOD_GAIN_INITIAL_MASK | JD_DEMOD_GAIN_TARGET_MASK | JD_DEMOD_GAIN_BLOCK_MASK},
    {JD_DEMOD_SCURVE_SUM, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_SCURVE_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_CLASS_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_STATUS, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_SNR, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_FREQ, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_GAIN, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_SYMBOL_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_LOCK_COUNT, ACCESS_RO, 0u, 0u},
    {JD_DEMOD_EVENT, ACCESS_RW1C, 0u, JD_DEMOD_EVENT_ALL},
    {JD_DEMOD_EVENT_MASK, ACCESS_RW, 0u, JD_DEMOD_EVENT_ALL},
};

int jd_map_global_count(void) { return (int)(sizeof global_map / sizeof global_map[0]); }

int jd_map_channel_count(void) { return (int)(sizeof channel_map / sizeof channel_map[0]); }

/* Return one field of a map entry: 0 address, 1 access, 2 reset, 3 writable bits */
static int field(const map_entry_t *entry, int which) {
  switch (which) {
    case 0: return (int)entry->address;
    case 1: return entry->access;
    case 2: return (int)entry->reset;
    default: return (int)entry->writable;
  }
}

int jd_map_global(int index, int which) { return field(&global_map[index], which); }

int jd_map_channel(int index, int which) { return field(&channel_map[index], which); }

int jd_map_channel_address(int channel, int offset) {
  return (int)JD_DEMOD_CHANNEL(channel, (unsigned)offset);
}

/* Named constants the testbench needs: 0 channels, 1..5 CTRL bits, 6 capability */
int jd_map_constant(int which) {
  switch (which) {
    case 0: return (int)JD_DEMOD_CHANNELS;
    case 1: return (int)JD_DEMOD_CTRL_ENABLE;
    case 2: return (int)JD_DEMOD_CTRL_LOOP_HOLD;
    case 3: return (int)JD_DEMOD_CTRL_COMMIT;
    case 4: return (int)JD_DEMOD_CTRL_RESTART;
    case 5: return (int)JD_DEMOD_CTRL_DRAIN;
    default: return (int)JD_DEMOD_CAPABILITY_RESET;
  }
}

#ifdef __cplusplus
}
#endif
