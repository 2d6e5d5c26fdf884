// Plant models
package tb_plant_pkg;

  localparam int MAX_CHANNELS = 64;
  localparam int PILOT_LENGTH = 36;
  localparam int PAYLOAD_LENGTH = 1440;
  localparam int FRAME_LENGTH = PILOT_LENGTH + PAYLOAD_LENGTH;
  localparam int PULSE_SPAN = 8;
  localparam int PULSE_PHASES = 64;
  localparam int PULSE_POINTS = 2 * PULSE_SPAN * PULSE_PHASES + 1;
  localparam int SYMBOL_RING = 64;
  localparam real PI = 3.14159265358979323846;
  localparam longint CLOCK_PERIOD = 2500;

  // Constellation codes as carried on TUSER
  localparam int CONST_QPSK = 0;
  localparam int CONST_8PSK = 1;
  localparam int CONST_16QAM = 2;
  localparam int CONST_64QAM = 3;

  // Pilot labels, QPSK Gray, loaded by the testbench
  int pilot_labels[PILOT_LENGTH];

  // Load the pilot labels, one hex digit a line
  function automatic void load_pilots(input string file_name);
    int file;
    int label;
    int count;
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot read the pilot sequence %s", file_name);
    count = 0;
    while (count < PILOT_LENGTH && $fscanf(
        file, "%h", label
    ) == 1) begin
      pilot_labels[count] = label & 3;
      count++;
    end
    $fclose(file);
    if (count != PILOT_LENGTH)
      $fatal(1, "%s holds %0d pilot labels, not %0d", file_name, count, PILOT_LENGTH);
  endfunction

  function automatic string constellation_name(input int constellation);
    case (constellation)
      CONST_QPSK:  return "QPSK";
      CONST_8PSK:  return "8PSK";
      CONST_16QAM: return "16QAM";
      default:     return "64QAM";
    endcase
  endfunction

  function automatic int bits_per_symbol(input int constellation);
    return constellation == CONST_QPSK ? 2 : constellation == CONST_8PSK ? 3 : constellation == CONST_16QAM ? 4 : 6;
  endfunction

  // Map a Gray label to its point at unit average energy
  function automatic void map_label(input int constellation, input int label, output real re,
                                    output real im);
    int n;
    int magnitude_i;
    int magnitude_q;
    case (constellation)
      CONST_QPSK: begin
        re = ((label & 1) != 0 ? -1.0 : 1.0) / $sqrt(2.0);
        im = ((label & 2) != 0 ? -1.0 : 1.0) / $sqrt(2.0);
      end
      CONST_8PSK: begin
        n  = label ^ (label >> 1) ^ (label >> 2);
        re = $cos(real'(n) * PI / 4.0);
        im = $sin(real'(n) * PI / 4.0);
      end
      CONST_16QAM: begin
        magnitude_i = (label & 2) != 0 ? 3 : 1;
        magnitude_q = (label & 8) != 0 ? 3 : 1;
        re = real'((label & 1) != 0 ? -magnitude_i : magnitude_i) / $sqrt(10.0);
        im = real'((label & 4) != 0 ? -magnitude_q : magnitude_q) / $sqrt(10.0);
      end
      default: begin
        magnitude_i = outer_inner_level((label >> 1) & 1, (label >> 2) & 1);
        magnitude_q = outer_inner_level((label >> 4) & 1, (label >> 5) & 1);
        re = real'((label & 1) != 0 ? -magnitude_i : magnitude_i) / $sqrt(42.0);
        im = real'((label & 8) != 0 ? -magnitude_q : magnitude_q) / $sqrt(42.0);
      end
    endcase
  endfunction

  // Level of one 64-QAM axis from its outer and inner bits
  function automatic int outer_inner_level(input int outer, input int inner);
    if (outer == 0) return inner == 0 ? 1 : 3;
    return inner != 0 ? 5 : 7;
  endfunction

  // Raised-cosine pulse at time t in symbols
  function automatic real raised_cosine(input real t, input real rolloff);
    real sinc;
    real denominator;
    if (t == 0.0) return 1.0;
    sinc = $sin(PI * t) / (PI * t);
    denominator = 1.0 - (2.0 * rolloff * t) * (2.0 * rolloff * t);
    if (denominator > -1.0e-9 && denominator < 1.0e-9)
      return (PI / 4.0) * $sin(PI / (2.0 * rolloff)) / (PI / (2.0 * rolloff));
    return sinc * $cos(PI * rolloff * t) / denominator;
  endfunction

  // Count rising clock edges up to a time on an edge
  function automatic longint edge_index(input longint now);
    return (now - CLOCK_PERIOD / 2) / CLOCK_PERIOD + 1;
  endfunction

  // Seed mixer so that neighbouring seeds give unrelated streams
  function automatic longint unsigned mix_seed(input longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  class tb_rng;
    longint unsigned state;
    bit gaussian_ready;
    real gaussian_spare;

    function new(input longint unsigned seed);
      state = mix_seed(seed);
      if (state == 0) state = 64'h1;
      gaussian_ready = 0;
    endfunction

    // Step xorshift64*
    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int below(input int limit);
      longint unsigned value;
      value = next() >> 33;
      return int'(value % longint'(limit));
    endfunction

    function real uniform();
      longint unsigned bits;
      bits = next() >> 11;
      return real'(bits) / 9007199254740992.0;
    endfunction

    // Draw a unit-variance normal value by Box-Muller
    function real gaussian();
      real radius;
      real angle;
      real u;
      if (gaussian_ready) begin
        gaussian_ready = 0;
        return gaussian_spare;
      end
      u = uniform();
      if (u < 1.0e-300) u = 1.0e-300;
      radius = $sqrt(-2.0 * $ln(u));
      angle = 2.0 * PI * uniform();
      gaussian_spare = radius * $sin(angle);
      gaussian_ready = 1;
      return radius * $cos(angle);
    endfunction
  endclass

  // Transmitter and channel of one carrier
  class tb_carrier;
    int channel;
    tb_rng data_rng;
    tb_rng noise_rng;

    // Settings
    real esn0_db;
    real freq_offset;
    real initial_phase;
    real phase_noise_variance;
    real timing_offset;
    real clock_offset_ppm;
    real rolloff;
    real amplitude;
    int frame_offset;
    int constellation_sequence[$];
    int random_constellations;
    longint slip_symbols[$];
    real slip_angle;
    bit noise_off;
    longint mute_sample;
    longint mute_length;
    bit mute_keeps_noise;

    // Es/N0 per frame, cycled, and the payload of one frame, or its first symbols, set apart
    real esn0_sequence[$];
    longint payload_esn0_frame;
    real payload_esn0_db;
    int payload_esn0_span;
    real window_turn;

    // Carrier level stepped from the first symbol of one frame on
    longint level_step_frame;
    real level_step_db;

    // Quadrature modulator imbalance of the transmitter
    real iq_gain_db;
    real iq_phase_deg;

    // State
    real pulse_table[PULSE_POINTS];
    real ring_re[SYMBOL_RING];
    real ring_im[SYMBOL_RING];
    longint symbols_made;
    longint samples_made;
    real phase_noise;
    int slips_applied;
    int clipped;
    int symbol_log;
    int sample_log;
    bit prepared;
    real last_phase;

    // Symbol instants on the sample grid, and the skips and stuffs they imply
    longint last_strobe_sample;
    longint timing_event_symbols[$];
    int timing_event_gaps[$];

    // Transmitted record, one entry a symbol
    byte unsigned sent_label[$];
    byte unsigned sent_constellation[$];
    bit sent_pilot[$];

    function new(input int channel_index, input longint unsigned seed);
      channel = channel_index;
      data_rng = new(seed * 131 + longint'(channel_index) * 2 + 1);
      noise_rng = new(seed * 131 + longint'(channel_index) * 2 + 2);
      esn0_db = 30.0;
      freq_offset = 0.0;
      initial_phase = 0.0;
      phase_noise_variance = 0.0;
      timing_offset = 0.0;
      clock_offset_ppm = 0.0;
      rolloff = 0.35;
      amplitude = 0.25;
      frame_offset = 0;
      random_constellations = 0;
      noise_off = 0;
      mute_sample = -1;
      mute_length = -1;
      mute_keeps_noise = 0;
      payload_esn0_frame = -1;
      payload_esn0_db = 0.0;
      payload_esn0_span = -1;
      window_turn = 0.0;
      level_step_frame = -1;
      level_step_db = 0.0;
      iq_gain_db = 0.0;
      iq_phase_deg = 0.0;
      symbols_made = 0;
      samples_made = 0;
      phase_noise = 0.0;
      slips_applied = 0;
      slip_angle = PI / 2.0;
      clipped = 0;
      symbol_log = 0;
      sample_log = 0;
      prepared = 0;
      last_phase = 0.0;
      last_strobe_sample = -1;
    endfunction

    // Fill the pulse table once the rolloff is set
    function void prepare();
      for (int i = 0; i < PULSE_POINTS; i++) begin
        pulse_table[i] =
            raised_cosine(real'(i - PULSE_SPAN * PULSE_PHASES) / real'(PULSE_PHASES), rolloff);
      end
      if (constellation_sequence.size() == 0 && random_constellations == 0)
        constellation_sequence.push_back(CONST_QPSK);
      prepared = 1;
    endfunction

    function int frame_constellation(input longint frame);
      int index;
      if (random_constellations != 0) return frame_choice(frame);
      index = int'(frame % longint'(constellation_sequence.size()));
      return constellation_sequence[index];
    endfunction

    // Pick a frame's constellation from the random mask, reproducibly
    function int frame_choice(input longint frame);
      longint unsigned hash;
      int choice;
      hash = mix_seed(longint'(channel) * 1000003 + frame * 7919 + 17);
      for (int attempt = 0; attempt < 16; attempt++) begin
        choice = int'(hash % 4);
        if (((random_constellations >> choice) & 1) != 0) return choice;
        hash = mix_seed(hash);
      end
      return CONST_QPSK;
    endfunction

    // Index the record through a plain int, which Verilator needs for a queue
    function int label_at(input longint symbol);
      int index;
      index = int'(symbol);
      return int'(sent_label[index]);
    endfunction

    function int constellation_at(input longint symbol);
      int index;
      index = int'(symbol);
      return int'(sent_constellation[index]);
    endfunction

    function longint symbols_sent();
      return longint'(sent_label.size());
    endfunction

    function int frame_position(input longint symbol);
      return int'((symbol + longint'(frame_offset)) % longint'(FRAME_LENGTH));
    endfunction

    function longint frame_number(input longint symbol);
      return (symbol + longint'(frame_offset)) / longint'(FRAME_LENGTH);
    endfunction

    // Es/N0 of a transmitted symbol, the list indexed through a plain int for Verilator
    function real esn0_at(input longint symbol);
      longint frame;
      int position;
      int index;
      if (symbol < 0) symbol = 0;
      frame = frame_number(symbol);
      position = frame_position(symbol);
      if (frame == payload_esn0_frame && position >= PILOT_LENGTH &&
          (payload_esn0_span < 0 || position < PILOT_LENGTH + payload_esn0_span))
        return payload_esn0_db;
      if (esn0_sequence.size() == 0) return esn0_db;
      index = int'(frame % longint'(esn0_sequence.size()));
      return esn0_sequence[index];
    endfunction

    // Amplitude at a transmitted symbol, with the level step from its frame on
    function real level_at(input longint symbol);
      if (symbol < 0) symbol = 0;
      if (level_step_frame < 0 || frame_number(symbol) < level_step_frame) return amplitude;
      return amplitude * $pow(10.0, level_step_db / 20.0);
    endfunction

    // The modulator's Q branch has gain g = 10^(dB/20) and leads by phi, so the baseband is
    // x = I + j g e^(j phi) Q = mu s + nu conj(s), with mu = (1 + g e^(j phi)) / 2 and
    // nu = (1 - g e^(j phi)) / 2. The image comes before the carrier's offsets and noise.
    function bit imbalanced();
      return iq_gain_db != 0.0 || iq_phase_deg != 0.0;
    endfunction

    function void imbalance_terms(output real mu_re, output real mu_im, output real nu_re,
                                  output real nu_im);
      real gain;
      real phi;
      gain  = $pow(10.0, iq_gain_db / 20.0);
      phi   = iq_phase_deg * PI / 180.0;
      mu_re = (1.0 + gain * $cos(phi)) / 2.0;
      mu_im = gain * $sin(phi) / 2.0;
      nu_re = (1.0 - gain * $cos(phi)) / 2.0;
      nu_im = -gain * $sin(phi) / 2.0;
    endfunction

    // Generate the next symbol into the ring
    function void make_symbol();
      int  position;
      int  constellation;
      int  label;
      real re;
      real im;
      real turned_re;
      bit  in_window;
      position = frame_position(symbols_made);
      if (position < PILOT_LENGTH) begin
        constellation = CONST_QPSK;
        label = pilot_labels[position];
      end else begin
        constellation = frame_constellation(frame_number(symbols_made));
        label = data_rng.below(1 << bits_per_symbol(constellation));
      end
      map_label(constellation, label, re, im);

      // Turn the classification window of the set-apart frame
      in_window = frame_number(symbols_made) == payload_esn0_frame && position >= PILOT_LENGTH &&
          position < PILOT_LENGTH + 130;
      if (window_turn != 0.0 && in_window) begin
        turned_re = re * $cos(window_turn) - im * $sin(window_turn);
        im = re * $sin(window_turn) + im * $cos(window_turn);
        re = turned_re;
      end
      ring_re[int'(symbols_made%SYMBOL_RING)] = re;
      ring_im[int'(symbols_made%SYMBOL_RING)] = im;
      sent_label.push_back(byte'(label));
      sent_constellation.push_back(byte'(position < PILOT_LENGTH ? CONST_QPSK : constellation));
      sent_pilot.push_back(position < PILOT_LENGTH);
      if (symbol_log != 0) begin
        $fdisplay(symbol_log, "%0d %0d %0d %0d %0d %0d %0.9f %0.9f", channel, symbols_made,
                  frame_number(symbols_made), position, constellation, label, re, im);
      end
      symbols_made++;
    endfunction

    function real pulse(input real t);
      real index;
      int  low;
      real fraction;
      if (t <= -real'(PULSE_SPAN) || t >= real'(PULSE_SPAN)) return 0.0;
      index = (t + real'(PULSE_SPAN)) * real'(PULSE_PHASES);
      low = int'($floor(index));
      fraction = index - real'(low);
      if (low >= PULSE_POINTS - 1) return pulse_table[PULSE_POINTS-1];
      return pulse_table[low] + fraction * (pulse_table[low+1] - pulse_table[low]);
    endfunction

    // Sample time in symbols, counted from the first symbol
    function real sample_time(input longint sample);
      return real'(PULSE_SPAN) + timing_offset + real'(sample) * 0.5 * (1.0 + clock_offset_ppm * 1.0e-6);
    endfunction

    function int quantize(input real value);
      int level;
      level = int'(value * 32768.0);
      if (level > 32767) begin
        level = 32767;
        clipped++;
      end
      if (level < -32768) begin
        level = -32768;
        clipped++;
      end
      return level;
    endfunction

    // Record a symbol instant between the previous sample and this one, and an uneven gap
    function void note_instants(input real t);
      real previous;
      longint strobe;
      int gap;
      if (samples_made == 0) return;
      previous = sample_time(samples_made - 1);
      strobe   = longint'($ceil(previous));
      if (real'(strobe) >= t) return;
      if (last_strobe_sample >= 0) begin
        gap = int'(samples_made - last_strobe_sample);
        if (gap != 2) begin
          timing_event_symbols.push_back(strobe);
          timing_event_gaps.push_back(gap);
        end
      end
      last_strobe_sample = samples_made;
    endfunction

    function bit muted();
      return mute_sample >= 0 && samples_made >= mute_sample &&
          (mute_length < 0 || samples_made < mute_sample + mute_length);
    endfunction

    // Produce the next TDATA word of this carrier
    function logic [31:0] next_sample();
      real t;
      real sum_re;
      real sum_im;
      real weight;
      real phase;
      real out_re;
      real out_im;
      real noise_sigma;
      real level;
      real mu_re;
      real mu_im;
      real nu_re;
      real nu_im;
      real modulated_re;
      longint first;
      longint last;
      int level_i;
      int level_q;
      if (!prepared) prepare();
      t = sample_time(samples_made);
      note_instants(t);
      last  = longint'($floor(t)) + PULSE_SPAN;
      first = last - 2 * PULSE_SPAN + 1;
      while (symbols_made <= last) make_symbol();

      // Sum the pulses
      sum_re = 0.0;
      sum_im = 0.0;
      for (longint k = first; k <= last; k++) begin
        if (k >= 0) begin
          weight = pulse(t - real'(k));
          sum_re += weight * ring_re[int'(k%SYMBOL_RING)];
          sum_im += weight * ring_im[int'(k%SYMBOL_RING)];
        end
      end

      // Drop the signal alone while muted, when the noise is to go on
      if (mute_keeps_noise && muted()) begin
        sum_re = 0.0;
        sum_im = 0.0;
      end

      // Add the conjugate image of the modulator, only when set, so a clean carrier keeps its bits
      if (imbalanced()) begin
        imbalance_terms(mu_re, mu_im, nu_re, nu_im);
        modulated_re = (mu_re + nu_re) * sum_re + (nu_im - mu_im) * sum_im;
        sum_im = (mu_im + nu_im) * sum_re + (mu_re - nu_re) * sum_im;
        sum_re = modulated_re;
      end

      // Advance phase noise and forced slips
      if (phase_noise_variance > 0.0) begin
        phase_noise += noise_rng.gaussian() *
            $sqrt(phase_noise_variance * 0.5 * (1.0 + clock_offset_ppm * 1.0e-6));
      end
      while (slip_symbols.size() > 0 && t >= real'(slip_symbols[0])) begin
        void'(slip_symbols.pop_front());
        slips_applied++;
      end

      // Rotate by the carrier phase
      phase = initial_phase + 2.0 * PI * freq_offset * t + phase_noise + real'(slips_applied) * slip_angle;
      last_phase = phase;
      out_re = sum_re * $cos(phase) - sum_im * $sin(phase);
      out_im = sum_re * $sin(phase) + sum_im * $cos(phase);

      // Add noise at the set Es/N0
      if (!noise_off) begin
        noise_sigma = $sqrt(0.5 / $pow(10.0, esn0_at(longint'($floor(t))) / 10.0));
        out_re += noise_sigma * noise_rng.gaussian();
        out_im += noise_sigma * noise_rng.gaussian();
      end

      // Scale signal and noise together, so a level step keeps the Es/N0
      level   = level_at(longint'($floor(t)));
      level_i = quantize(out_re * level);
      level_q = quantize(out_im * level);

      // Silence the carrier from a set sample, for a set length or for good
      if (!mute_keeps_noise && muted()) begin
        level_i = 0;
        level_q = 0;
      end
      if (sample_log != 0) begin
        $fdisplay(sample_log, "%0d %0d %0.9f %0.9f %0d %0d", channel, samples_made, t, phase,
                  level_i, level_q);
      end
      samples_made++;
      return {level_q[15:0], level_i[15:0]};
    endfunction
  endclass

  // TDM schedule of the channelizer
  class tb_schedule;
    tb_rng rng;
    bit active[MAX_CHANNELS];
    real period[MAX_CHANNELS];
    real due[MAX_CHANNELS];
    longint last_slot[MAX_CHANNELS];
    int min_gap[MAX_CHANNELS];
    int burst_length[MAX_CHANNELS];
    int burst_left[MAX_CHANNELS];
    bit jitter[MAX_CHANNELS];
    bit paused[MAX_CHANNELS];
    real jitter_next[MAX_CHANNELS];
    longint remaining[MAX_CHANNELS];
    longint slot;
    longint idle_slots;
    longint max_backlog;

    function new(input longint unsigned seed);
      rng = new(seed * 7 + 3);
      slot = 0;
      idle_slots = 0;
      max_backlog = 0;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        active[c] = 0;
        period[c] = 1.0e12;
        due[c] = 0.0;
        last_slot[c] = -1000;
        min_gap[c] = 4;
        burst_length[c] = 1;
        burst_left[c] = 1;
        jitter[c] = 0;
        paused[c] = 0;
        jitter_next[c] = 0.0;
        remaining[c] = -1;
      end
    endfunction

    // Add a carrier at a rate in Msample/s of the 400 Msample/s stream
    function void add(input int channel, input real rate_msps, input real start);
      active[channel] = 1;
      period[channel] = 400.0 / rate_msps;
      due[channel] = start;
    endfunction

    // Make a carrier send bursts of back-to-back samples
    function void set_burst(input int channel, input int length);
      burst_length[channel] = length;
      burst_left[channel] = length;
      min_gap[channel] = 1;
    endfunction

    // Make a carrier send at gaps of three or five slots
    function void set_jitter(input int channel);
      jitter[channel]  = 1;
      min_gap[channel] = 3;
    endfunction

    function void limit(input int channel, input longint count);
      remaining[channel] = count;
    endfunction

    // Choose the channel of the next slot, or -1 for an idle slot
    function int pick();
      int best;
      longint backlog;
      best = -1;
      backlog = 0;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        // Skip the samples of a paused carrier, as a channelizer would
        while (active[c] && paused[c] && due[c] <= real'(slot))
        due[c] += jitter[c] ? 4.0 : period[c];
        if (active[c] && !paused[c] && remaining[c] != 0 && due[c] <= real'(slot)) begin
          backlog += longint'($floor((real'(slot) - due[c]) / period[c])) + 1;
          if (slot - last_slot[c] >= longint'(min_gap[c])) begin
            if (jitter[c] || burst_left[c] < burst_length[c]) begin
              best = c;
              break;
            end
            if (best < 0 || due[c] < due[best]) best = c;
          end
        end
      end
      if (backlog > max_backlog) max_backlog = backlog;
      if (best >= 0) advance(best);
      else idle_slots++;
      slot++;
      return best;
    endfunction

    function void advance(input int channel);
      last_slot[channel] = slot;
      if (remaining[channel] > 0) remaining[channel]--;
      if (jitter[channel]) begin
        // Draw the order of each pair of gaps, so the carrier keeps its mean rate within one sample
        if (jitter_next[channel] == 0.0) begin
          jitter_next[channel] = rng.below(2) != 0 ? 3.0 : 5.0;
          due[channel] += 8.0 - jitter_next[channel];
        end else begin
          due[channel] += jitter_next[channel];
          jitter_next[channel] = 0.0;
        end
      end else if (burst_length[channel] > 1) begin
        burst_left[channel]--;
        if (burst_left[channel] == 0) begin
          burst_left[channel] = burst_length[channel];
          due[channel] += period[channel] * real'(burst_length[channel]);
        end
      end else begin
        due[channel] += period[channel];
      end
    endfunction
  endclass

endpackage
