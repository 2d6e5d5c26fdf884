// Frame test plant
package tb_frame_pkg;
  import jd_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real SIGNAL_SCALE = real'(1 << SIGNAL_FRAC_BITS);

  // Quadrant index of a QPSK label
  function automatic int label_quadrant(logic [1:0] label);
    logic mixed;
    mixed = label[1] ^ label[0];
    return 2 * int'(label[1]) + int'(mixed);
  endfunction

  // Point of a constellation label before scaling, and the scale to unit energy
  function automatic void constellation_point(input int constellation, input int label,
                                              output real i, output real q, output real level);
    real angle;
    case (constellation)
      0: begin
        i = (label & 1) ? -1.0 : 1.0;
        q = (label & 2) ? -1.0 : 1.0;
        level = 1.0 / $sqrt(2.0);
      end
      1: begin
        angle = (label % 8) * PI / 4.0;
        i = $cos(angle);
        q = $sin(angle);
        level = 1.0;
      end
      2: begin
        i = 2.0 * (label % 4) - 3.0;
        q = 2.0 * ((label >> 2) % 4) - 3.0;
        level = 1.0 / $sqrt(10.0);
      end
      default: begin
        i = 2.0 * (label % 8) - 7.0;
        q = 2.0 * ((label >> 3) % 8) - 7.0;
        level = 1.0 / $sqrt(42.0);
      end
    endcase
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic sample_word_t quantize(real value);
    real scaled;
    scaled = value * SIGNAL_SCALE;
    if (scaled > 32767.0) scaled = 32767.0;
    if (scaled < -32768.0) scaled = -32768.0;
    return sample_word_t'($rtoi(scaled >= 0.0 ? scaled + 0.5 : scaled - 0.5));
  endfunction

  // Wrap an angle in degrees to (-180, 180]
  function automatic real wrap_degrees(real angle);
    real wrapped;
    wrapped = angle;
    while (wrapped > 180.0) wrapped -= 360.0;
    while (wrapped <= -180.0) wrapped += 360.0;
    return wrapped;
  endfunction

  // Expected rotation step of a residual angle, by the mode's resolution
  function automatic int expected_step(real residual_degrees, constellation_mode_e mode);
    real unit;
    int  steps;
    unit = (mode == MODE_8PSK) ? 45.0
        : (mode inside {MODE_BLIND, MODE_16QAM, MODE_64QAM}) ? 22.5 : 90.0;
    steps = $rtoi($floor(wrap_degrees(residual_degrees) / unit + 0.5));
    return (steps * $rtoi(unit / 22.5) + 64) % 16;
  endfunction

  // Square sum of the 8PSK candidate from which a window fails the level ceiling
  localparam int LEVEL_SQUARE_LIMIT = 23296;

  function automatic int clip_int(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int sign_of(int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  // Coherent pilot sum of quadrant resolution, loaded at pilot 0 and added through pilot 31.
  // Each term is the derotated symbol shifted right by 6 and turned back by its pilot's quadrant,
  // a negation saturating at 511, and the sum saturates at +-8191.
  localparam int COHERENT_SHIFT = 6;
  localparam int COHERENT_TERM_LIMIT = 511;
  localparam int COHERENT_SUM_LIMIT = 8191;
  localparam int COHERENT_TANGENTS[3] = '{51, 106, 171};
  localparam int RESIDUAL_SECTORS = 32;

  function automatic void coherent_pilot(inout int sum_i, inout int sum_q, input int symbol_i,
                                         input int symbol_q, input int position);
    int i;
    int q;
    int term_i;
    int term_q;
    i = symbol_i >>> COHERENT_SHIFT;
    q = symbol_q >>> COHERENT_SHIFT;
    unique case (label_quadrant(
        PILOT_LABELS[position]
    ))
      0: begin
        term_i = i;
        term_q = q;
      end
      1: begin
        term_i = q;
        term_q = clip_int(-i, -COHERENT_TERM_LIMIT - 1, COHERENT_TERM_LIMIT);
      end
      2: begin
        term_i = clip_int(-i, -COHERENT_TERM_LIMIT - 1, COHERENT_TERM_LIMIT);
        term_q = clip_int(-q, -COHERENT_TERM_LIMIT - 1, COHERENT_TERM_LIMIT);
      end
      default: begin
        term_i = clip_int(-q, -COHERENT_TERM_LIMIT - 1, COHERENT_TERM_LIMIT);
        term_q = i;
      end
    endcase
    if (position == 0) begin
      sum_i = term_i;
      sum_q = term_q;
    end else begin
      sum_i = clip_int(sum_i + term_i, -COHERENT_SUM_LIMIT, COHERENT_SUM_LIMIT);
      sum_q = clip_int(sum_q + term_q, -COHERENT_SUM_LIMIT, COHERENT_SUM_LIMIT);
    end
  endfunction

  // Residual rotation r32 of a coherent sum in 11.25-degree units: the sector s32 of the sum
  // from the tangents of 11.25, 22.5 and 33.75 degrees, less the 45 degrees of the pilots
  function automatic int pilot_residual(int sum_i, int sum_q);
    int magnitude_i;
    int magnitude_q;
    int octant;
    int sector;
    magnitude_i = (sum_i < 0) ? -sum_i : sum_i;
    magnitude_q = (sum_q < 0) ? -sum_q : sum_q;
    octant = 0;
    foreach (COHERENT_TANGENTS[k]) begin
      if (magnitude_q <= magnitude_i) begin
        octant += int'(256 * magnitude_q >= COHERENT_TANGENTS[k] * magnitude_i);
      end else begin
        octant += int'(256 * magnitude_i >= COHERENT_TANGENTS[k] * magnitude_q);
      end
    end
    if (magnitude_q > magnitude_i) octant = 7 - octant;
    if (sum_i >= 0 && sum_q >= 0) sector = octant;
    else if (sum_q >= 0) sector = 15 - octant;
    else if (sum_i < 0) sector = 16 + octant;
    else sector = 31 - octant;
    return (sector + RESIDUAL_SECTORS - 4) % RESIDUAL_SECTORS;
  endfunction

  // The pass at position 32 finds the pilots aligned on a trusted block with r32 of 0 or 31
  function automatic bit pilots_aligned(bit trusted, int residual);
    return trusted && (residual == 0 || residual == RESIDUAL_SECTORS - 1);
  endfunction

  // It finds them a quadrant step away on a trusted block with r32 of 7, 8, 15, 16, 23 or 24, the
  // two sectors either side of a turn by 90, 180 or 270 degrees
  function automatic bit pilots_quadrant(bit trusted, int residual);
    int turn;
    if (!trusted) return 1'b0;
    for (int quarter = 1; quarter < 4; quarter++) begin
      turn = quarter * RESIDUAL_SECTORS / 4;
      if (residual == turn - 1 || residual == turn) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Classifier error word of the 8PSK candidate for a derotated Q4.12 symbol
  function automatic int psk_level_word(int symbol_i, int symbol_q);
    int w_i;
    int w_q;
    int a;
    int b;
    int s_i;
    int s_q;
    int d_i;
    int d_q;
    int x;
    w_i = clip_int((symbol_i * 4074 - symbol_q * 428 + 2048) >>> 12, -32768, 32767);
    w_q = clip_int((symbol_i * 428 + symbol_q * 4074 + 2048) >>> 12, -32768, 32767);
    a   = (w_i < 0) ? -w_i : w_i;
    b   = (w_q < 0) ? -w_q : w_q;
    s_i = (w_i < 0) ? -1 : 1;
    s_q = (w_q < 0) ? -1 : 1;
    if (128 * b < 53 * a) begin
      d_i = s_i * 4096;
      d_q = 0;
    end else if (128 * a < 53 * b) begin
      d_i = 0;
      d_q = s_q * 4096;
    end else begin
      d_i = s_i * 2896;
      d_q = s_q * 2896;
    end
    x = sign_of(w_i) * (w_q - d_q) - sign_of(w_q) * (w_i - d_i);
    return clip_int((x + 64) >>> 7, -31, 31);
  endfunction

  // Step that undoes a residual at 11.25 degrees, in 11.25-degree units
  function automatic int fine_step(real residual_degrees);
    return ($rtoi($floor(wrap_degrees(residual_degrees) / 11.25 + 0.5)) + 64) % 32;
  endfunction

  // Step in 22.5-degree units that judges a block after a held payload from its fine step j:
  // a slip of the nearest symmetry multiple within one unit of j, else a correction
  function automatic int held_judged_step(int written, bit octant_symmetry);
    int unit;
    int nearest;
    unit = octant_symmetry ? 4 : 8;
    nearest = unit * ((written + unit / 2) / unit);
    if (written - nearest >= -1 && written - nearest <= 1) return (nearest % 32) / 2;
    return ((written + 1) >> 1) % 16;
  endfunction

  // Transmitter and channel of one carrier
  class carrier;
    int channel;
    constellation_mode_e mode;
    real phase_degrees;
    real offset;
    real noise_sigma;
    int position;
    int symbol_index;
    bit pilots_on;
    bit payload_8psk;
    bit payload_silent;
    // Directed quadrant indices sent before the frame, and the quadrant of the last symbol
    int lead[$];
    int quadrant;
    // Pilot symbols turned by 180 degrees while damage is set
    bit turned[PILOT_LENGTH];
    bit damage;

    function new(int channel, constellation_mode_e mode, real phase_degrees, real offset,
                 real es_n0_db, int position);
      this.channel = channel;
      this.mode = mode;
      this.phase_degrees = phase_degrees;
      this.offset = offset;
      this.noise_sigma = $sqrt(0.5 / $pow(10.0, es_n0_db / 10.0));
      this.position = position;
      this.symbol_index = 0;
      this.pilots_on = 1'b1;
      this.payload_8psk = (mode == MODE_8PSK);
      this.payload_silent = 1'b0;
    endfunction

    // Produce the next received symbol and advance the frame
    function automatic void next(output real i_value, output real q_value,
                                 output int symbol_position, output bit symbol_pilot);
      real angle;
      real carrier_angle;
      symbol_position = position;
      symbol_pilot = pilots_on && (position < PILOT_LENGTH);
      if (lead.size() > 0) begin
        symbol_position = -1;
        symbol_pilot = 1'b0;
        quadrant = lead.pop_front();
        angle = 45.0 + 90.0 * real'(quadrant);
      end else if (symbol_pilot) begin
        quadrant = label_quadrant(PILOT_LABELS[position]);
        if (damage && turned[position]) quadrant = (quadrant + 2) % 4;
        angle = 45.0 + 90.0 * real'(quadrant);
      end else if (payload_8psk) begin
        quadrant = -1;
        angle = 45.0 * real'($urandom_range(7));
      end else begin
        quadrant = $urandom_range(3);
        angle = 45.0 + 90.0 * real'(quadrant);
      end
      carrier_angle = phase_degrees + 360.0 * offset * real'(symbol_index);
      angle = (angle + carrier_angle) * PI / 180.0;
      i_value = noise_sigma * gaussian();
      q_value = noise_sigma * gaussian();
      if (symbol_pilot || !payload_silent) begin
        i_value += $cos(angle);
        q_value += $sin(angle);
      end
      if (symbol_position >= 0) position = (position + 1) % FRAME_LENGTH;
      symbol_index++;
    endfunction
  endclass

endpackage
