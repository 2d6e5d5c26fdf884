// Register block timing rules

// Sweep in cycles 0 to 63 after the internal reset, ports open in cycle 64
localparam int SWEEP_ROWS = NUM_CHANNELS;
localparam int READY_FIRST_CYCLE = SWEEP_ROWS;

// Flop and status reads are performed in the cycle after the AR handshake
localparam int READ_SAMPLE_DELAY = 1;

// Cycles of the unit reports after the issue of their pass
localparam int AGC_OFFSET = 6;
localparam int TIMING_OFFSET = 18;
localparam int DEROTATOR_OFFSET = 28;
localparam int PHASE_OFFSET = 32;
localparam int FRAME_OFFSET = 32;
localparam int CLASS_OFFSET = 32;
localparam int LOCK_OFFSET = 33;
localparam int SNR_OFFSET = 42;
localparam int OUTPUT_OFFSET = 44;
localparam int RETIRE_OFFSET = 61;
localparam int BEAT_OFFSET = 64;

// The update reads copy A at the retirement and writes both copies two cycles later
localparam int UPDATE_READ_OFFSET = RETIRE_OFFSET;
localparam int UPDATE_WRITE_DELAY = 2;

// Global counters include a port pulse from the cycle after it. The egress
// registers its beat pulse and OUTPUT_COUNT includes a beat from the second
// cycle after its handshake, which leaves one cycle to the register block.
localparam int COUNT_DELAY = 1;
