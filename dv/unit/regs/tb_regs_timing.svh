// Register block timing rules

// Sweep and ready, counted from cycle 0, the first cycle with the internal reset released
localparam int SWEEP_ROWS = NUM_CHANNELS;
localparam int READY_FIRST_CYCLE = SWEEP_ROWS;

// Host reads sample in the cycle after the AR handshake
localparam int READ_SAMPLE_DELAY = 1;

// Offsets of the unit reports of one pass from the pass's AGC report
localparam int AGC_OFFSET = 0;
localparam int TIMING_OFFSET = 6;
localparam int FRAME_OFFSET = 10;
localparam int CLASS_OFFSET = 10;
localparam int PHASE_OFFSET = 14;
localparam int LOCK_OFFSET = 15;
localparam int SNR_OFFSET = 20;
localparam int OUTPUT_OFFSET = 22;
localparam int RETIRE_OFFSET = 30;

// Status update: read of copy A and write of both copies
localparam int UPDATE_READ_OFFSET = RETIRE_OFFSET;
localparam int UPDATE_WRITE_DELAY = 2;

// A host read sees the pending clear bits of this cycle, counted from its RAM read
localparam int HOST_CLEAR_SAMPLE = 0;

// The shadow RAM write of a host CFG write, counted from its write cycle
localparam int CFG_WRITE_DELAY = 0;

// Global counters include a port pulse from this many cycles after it
localparam int COUNT_DELAY = 2;

// Configuration word of a read at issue, and the active write of a copy
localparam int CONFIG_READ_LATENCY = 1;
