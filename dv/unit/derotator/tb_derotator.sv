// Derotator unit testbench
module tb_derotator;
  import jd_pkg::*;

  // Gain of fourteen micro-rotations, the product of sqrt(1 + 2^-2i)
  localparam real CORDIC_GAIN = 1.6467602540312922;
  localparam real TWO_PI = 6.283185307179586;
  localparam int ITERATIONS = 14;
  localparam int IMAGE_ITERATIONS = 10;
  localparam real TOLERANCE_LSB = 1.0;
  localparam real TOLERANCE_RELATIVE = 1.3e-4;
  // The image term adds the floors of its products and of nine shifted turns, each at most one
  // 2^-5 LSB per part and grown by at most the gain: (1 + 9) * sqrt(2) * 1.647 / 32 < 0.75 LSB.
  // Ten turns leave an angle below atan(2^-9), 1.96e-3 of the term.
  localparam real TOLERANCE_IMAGE_LSB = 0.75;
  localparam real TOLERANCE_IMAGE_RELATIVE = 2.0e-3;
  localparam int ERROR_DELAY = 14;
  localparam int OUTPUT_DELAY = 10;
  localparam int WRITE_DELAY = 4;
  localparam int SLOT_COUNTS = 8;
  // The banks sweep their rows in the first NUM_CHANNELS cycles after reset and take no access
  localparam int SWEEP_CYCLES = NUM_CHANNELS;
  // A pass is in flight until its error write, ERROR_DELAY cycles after the issue
  localparam int IN_FLIGHT_CYCLES = ERROR_DELAY;
  localparam int CLEAR_TO_PASS = 2;
  localparam longint WATCHDOG_CYCLES = 64'd20_000_000;
  localparam longint FINE_MODULUS = 64'h8000_0000;
  localparam longint FREQ_LIMIT = 64'h0800_0000;
  localparam int GAIN_POINT = 21;
  localparam int COEFF_LIMIT = 4096;
  // Range of the queue word, which the phase detector clamps to plus and minus 255
  localparam int QUEUE_WORD_MIN = -(2 ** (LOOP_ERROR_WIDTH - 1));
  localparam int QUEUE_WORD_MAX = 2 ** (LOOP_ERROR_WIDTH - 1) - 1;

  typedef struct {
    longint cycle;
    int     channel;
    longint phase;
    longint freq;
    int     coeff_i;
    int     coeff_q;
  } bank_expect_t;

  typedef struct {
    longint       cycle;
    symbol_pass_t pass;
    bit           update;
    longint       phase;
    longint       freq;
    int           coeff_i;
    int           coeff_q;
    bit           clamp;
    complex_t     symbol;
  } output_expect_t;

  typedef struct {
    longint             cycle;
    phase_error_write_t write;
  } error_expect_t;

  typedef struct {
    longint effective;
    int     channel;
    int     value;
    bit     increment;
  } store_write_t;

  typedef struct {
    longint phase;
    longint freq;
    int     symbol_i;
    int     symbol_q;
    int     coeff_i;
    int     coeff_q;
    bit     clamp;
  } record_t;

  logic clk;
  logic rst_n;
  symbol_pass_t pass_in;
  rotated_pass_t pass_out;
  freq_integrator_t freq_out;
  derotator_status_t status_out;
  phase_error_write_t error_write;
  update_write_t update_write;
  freq_handoff_write_t handoff_write;
  channel_clear_t clear;

  longint cycle;
  int checks;
  int errors;
  int clamp_events;
  int corrected_symbols;
  longint angles[ITERATIONS];

  // Model every channel
  longint model_phase[NUM_CHANNELS];
  longint model_freq[NUM_CHANNELS];
  int model_coeff_i[NUM_CHANNELS];
  int model_coeff_q[NUM_CHANNELS];
  int model_symbols[NUM_CHANNELS];
  int model_errors[NUM_CHANNELS][256];
  bit slot_pending[NUM_CHANNELS];
  update_kind_e slot_kind[NUM_CHANNELS];
  int slot_payload[NUM_CHANNELS];
  int slot_count[NUM_CHANNELS];
  int store_value[NUM_CHANNELS];
  bit store_handoff[NUM_CHANNELS];
  int next_count[NUM_CHANNELS];
  longint last_issue[NUM_CHANNELS];
  longint last_clear[NUM_CHANNELS];
  longint last_clear_any;

  bank_expect_t bank_queue[$];
  output_expect_t output_queue[$];
  error_expect_t error_queue[$];
  store_write_t store_queue[$];
  record_t records[NUM_CHANNELS][$];

  jd_derotator u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .timing_derotator_pass_s0      (pass_in),
      .derotator_symbol_pass_s10     (pass_out),
      .derotator_detector_freq_s10   (freq_out),
      .derotator_registers_status_s10(status_out),
      .detector_derotator_error      (error_write),
      .frame_derotator_update        (update_write),
      .freq_derotator_handoff        (handoff_write),
      .ingress_ctx_clear             (clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a run that hangs
  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  // Count a check and report a failure
  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Build the angle table from its definition, round(a) = floor(a + 1/2)
  function automatic void build_angles();
    for (int i = 0; i < ITERATIONS; i++) begin
      angles[i] = longint'($floor($atan(2.0 ** (-i)) * 16777216.0 / TWO_PI + 0.5));
    end
  endfunction

  // Gain term in fine LSBs of 2^-31 cycle, floor(E m 2^(21 - x)), floor on a right shift
  function automatic longint gain_term(input longint error, input loop_gain_t gain);
    longint product;
    product = error * longint'(gain.mantissa);
    if (gain.exponent <= GAIN_POINT) begin
      return product * (longint'(1) << (GAIN_POINT - gain.exponent));
    end
    return product >>> (gain.exponent - GAIN_POINT);
  endfunction

  // Rotate by the phase and take the image of the coefficient off, as the chapters give it
  function automatic complex_t rotate_exact(input longint phase, input complex_t symbol,
                                            input int coeff_i, input int coeff_q);
    longint x;
    longint y;
    longint z;
    longint image_x;
    longint image_y;
    longint turned_x;
    longint turned_y;
    longint next_x;
    longint next_y;
    longint direction;
    bit turns[ITERATIONS];
    int quadrant;
    complex_t result;
    quadrant = (int'(phase >> 22) + int'((phase >> 21) & 1)) % 4;
    z = longint'($signed(22'(phase)));
    image_x = (longint'(coeff_i) * symbol.i + longint'(coeff_q) * symbol.q) >>> 9;
    image_y = (longint'(coeff_i) * symbol.q - longint'(coeff_q) * symbol.i) >>> 9;
    x = longint'(symbol.i) * 32;
    y = longint'(symbol.q) * 32;
    case (quadrant)
      0: begin
        turned_x = image_x;
        turned_y = image_y;
      end
      1: begin
        {x, y}   = {y, -x - 1};
        turned_x = image_y;
        turned_y = -image_x;
      end
      2: begin
        {x, y}   = {-x - 1, -y - 1};
        turned_x = -image_x;
        turned_y = -image_y;
      end
      default: begin
        {x, y}   = {-y - 1, x};
        turned_x = -image_y;
        turned_y = image_x;
      end
    endcase
    for (int i = 0; i < ITERATIONS; i++) begin
      turns[i] = z >= 0;
      direction = turns[i] ? 1 : -1;
      next_x = x + direction * (y >>> i);
      next_y = y - direction * (x >>> i);
      z = z - direction * angles[i];
      x = next_x;
      y = next_y;
    end
    for (int i = 0; i < IMAGE_ITERATIONS; i++) begin
      direction = turns[i] ? 1 : -1;
      next_x = turned_x + direction * (turned_y >>> i);
      next_y = turned_y - direction * (turned_x >>> i);
      turned_x = next_x;
      turned_y = next_y;
    end
    result.i = signal_t'(clamp((x - turned_x + 16) >>> 5, -32768, 32767));
    result.q = signal_t'(clamp((y + turned_y + 16) >>> 5, -32768, 32767));
    return result;
  endfunction

  // Loop update and coefficient of one symbol
  function automatic void model_symbol(input int channel, input int count, input bit hold,
                                       input chan_config_t configuration, output int coeff_i,
                                       output int coeff_q, output bit clamp_event);
    longint error;
    longint alpha_term;
    longint beta_term;
    longint handoff;
    longint step;
    longint freq_sum;
    longint phase_sum;
    bit due;
    bit increment;
    longint sum_i;
    longint sum_q;
    int read_i;
    int read_q;
    error = 0;
    if (model_symbols[channel] >= 4 && !hold) begin
      error = model_errors[channel][(count-4)&255];
    end

    // Consume a due update whatever the hold and the corrector setting
    due = slot_pending[channel] && (count % SLOT_COUNTS) == slot_count[channel];
    step = 0;
    handoff = 0;
    increment = 1'b0;
    if (due) begin
      slot_pending[channel] = 1'b0;
      case (slot_kind[channel])
        UPDATE_PHASE_STEP: step = slot_payload[channel] & 31;
        UPDATE_HANDOFF: handoff = longint'($signed(12'(store_value[channel])));
        UPDATE_INCREMENT: increment = 1'b1;
        default: ;
      endcase
    end

    // Loop with seven fraction bits
    alpha_term = gain_term(error, configuration.phase_alpha);
    beta_term  = gain_term(error, configuration.phase_beta);
    freq_sum   = model_freq[channel] + handoff * 65536;
    phase_sum  = model_phase[channel] * 128 + step * (longint'(1) << 26) + alpha_term + beta_term;
    if (!hold) begin
      phase_sum += freq_sum;
    end
    phase_sum = phase_sum & (FINE_MODULUS - 1);
    model_phase[channel] = phase_sum >> 7;
    model_freq[channel] = clamp(freq_sum + beta_term, -FREQ_LIMIT, FREQ_LIMIT - 1);

    // Coefficient, stepped by a due increment, zero when disabled
    read_i = model_coeff_i[channel];
    read_q = model_coeff_q[channel];
    coeff_i = read_i;
    coeff_q = read_q;
    clamp_event = 1'b0;
    if (increment) begin
      sum_i = longint'(read_i) + longint'($signed(8'(slot_payload[channel])));
      sum_q = longint'(read_q) + longint'($signed(8'(store_value[channel])));
      coeff_i = int'(clamp(sum_i, -COEFF_LIMIT, COEFF_LIMIT - 1));
      coeff_q = int'(clamp(sum_q, -COEFF_LIMIT, COEFF_LIMIT - 1));
      clamp_event = sum_i != coeff_i || sum_q != coeff_q;
    end
    if (!configuration.iq_enable) begin
      coeff_i = 0;
      coeff_q = 0;
      clamp_event = 1'b0;
    end
    model_coeff_i[channel] = coeff_i;
    model_coeff_q[channel] = coeff_q;
    model_symbols[channel]++;
  endfunction

  function automatic void model_clear(input int channel);
    model_phase[channel] = 0;
    model_freq[channel] = 0;
    model_coeff_i[channel] = 0;
    model_coeff_q[channel] = 0;
    model_symbols[channel] = 0;
    slot_pending[channel] = 1'b0;
    store_handoff[channel] = 1'b0;
  endfunction

  // Compare a derotated symbol with y = z - w conj(z) in real arithmetic
  function automatic void check_rotation(input symbol_pass_t pass, input complex_t symbol,
                                         input longint phase, input int coeff_i, input int coeff_q);
    real angle;
    real in_i;
    real in_q;
    real rotated_i;
    real rotated_q;
    real weight_i;
    real weight_q;
    real expect_i;
    real expect_q;
    real magnitude;
    real limit;
    angle = TWO_PI * real'(phase) / 16777216.0;
    in_i = real'(pass.symbol.i);
    in_q = real'(pass.symbol.q);
    rotated_i = CORDIC_GAIN * (in_i * $cos(angle) + in_q * $sin(angle));
    rotated_q = CORDIC_GAIN * (in_q * $cos(angle) - in_i * $sin(angle));
    weight_i = real'(coeff_i) / 16384.0;
    weight_q = real'(coeff_q) / 16384.0;
    expect_i = rotated_i - (weight_i * rotated_i + weight_q * rotated_q);
    expect_q = rotated_q - (weight_q * rotated_i - weight_i * rotated_q);
    magnitude = CORDIC_GAIN * $sqrt(in_i * in_i + in_q * in_q);
    limit = TOLERANCE_LSB + TOLERANCE_RELATIVE * magnitude;
    if (coeff_i != 0 || coeff_q != 0) begin
      limit += TOLERANCE_IMAGE_LSB +
          TOLERANCE_IMAGE_RELATIVE * magnitude * $sqrt(weight_i * weight_i + weight_q * weight_q);
    end
    expect_i = expect_i > 32767.0 ? 32767.0 : (expect_i < -32768.0 ? -32768.0 : expect_i);
    expect_q = expect_q > 32767.0 ? 32767.0 : (expect_q < -32768.0 ? -32768.0 : expect_q);
    check(
        (real'(symbol.i) - expect_i) <= limit && (expect_i - real'(symbol.i)) <= limit
        && (real'(symbol.q) - expect_q) <= limit && (expect_q - real'(symbol.q)) <= limit,
        $sformatf(
        "(%0d, %0d) by phase %0d with w (%0d, %0d) gives (%0d, %0d), expected (%.2f, %.2f) within %.2f",
        pass.symbol.i,
        pass.symbol.q,
        phase,
        coeff_i,
        coeff_q,
        symbol.i,
        symbol.q,
        expect_i,
        expect_q,
        limit
        ));
  endfunction

  // Check what the design shows in this cycle
  task automatic monitor();
    bank_expect_t   bank_expect;
    output_expect_t output_expect;
    derotator_ctx_t written;
    written = derotator_ctx_t'(u_dut.u_bank.owner_bank_write_data);
    if (u_dut.u_bank.owner_bank_write) begin
      if (bank_queue.size() == 0) begin
        check(1'b0, "bank write without a symbol pass");
      end else begin
        bank_expect = bank_queue.pop_front();
        check(bank_expect.cycle + WRITE_DELAY == cycle, "bank write out of time");
        check(
            u_dut.u_bank.owner_bank_write_channel == channel_t'(bank_expect.channel)
            && written.phase == phase_t'(bank_expect.phase)
            && longint'(written.freq) == bank_expect.freq
            && int'(written.coeff.i) == bank_expect.coeff_i
            && int'(written.coeff.q) == bank_expect.coeff_q,
            $sformatf(
            "channel %0d writes phase %0d freq %0d w (%0d, %0d), model %0d %0d (%0d, %0d)",
            u_dut.u_bank.owner_bank_write_channel,
            written.phase,
            written.freq,
            written.coeff.i,
            written.coeff.q,
            bank_expect.phase,
            bank_expect.freq,
            bank_expect.coeff_i,
            bank_expect.coeff_q
            ));
      end
    end else begin
      check(bank_queue.size() == 0 || bank_queue[0].cycle + WRITE_DELAY != cycle,
            "bank write missing");
    end

    if (pass_out.valid) begin
      if (output_queue.size() == 0) begin
        check(1'b0, "output pass without an input pass");
      end else begin
        output_expect = output_queue.pop_front();
        check(output_expect.cycle + OUTPUT_DELAY == cycle, "output pass out of time");
        check(
            pass_out.drain == output_expect.pass.drain
            && pass_out.strobe == output_expect.pass.strobe
            && pass_out.channel == output_expect.pass.channel
            && pass_out.sample_count == output_expect.pass.sample_count
            && pass_out.symbol_count == output_expect.pass.symbol_count
            && pass_out.loop_hold == output_expect.pass.loop_hold
            && pass_out.commit_pending == output_expect.pass.commit_pending
            && pass_out.configuration == rotated_config(
            output_expect.pass.configuration), "output pass fields differ from the input pass");
        check(status_out.valid == output_expect.update,
              "status valid differs from the symbol pass");
        if (output_expect.update) begin
          check_rotation(output_expect.pass, pass_out.symbol, output_expect.phase,
                         output_expect.coeff_i, output_expect.coeff_q);
          check(pass_out.symbol == output_expect.symbol, $sformatf(
                "symbol (%0d, %0d) differs from the exact rotation (%0d, %0d)",
                pass_out.symbol.i,
                pass_out.symbol.q,
                output_expect.symbol.i,
                output_expect.symbol.q
                ));
          check(longint'(freq_out) == output_expect.freq,
                "frequency output differs from the model");
          check(
              status_out.channel == output_expect.pass.channel
              && int'(status_out.coeff.i) == output_expect.coeff_i
              && int'(status_out.coeff.q) == output_expect.coeff_q
              && status_out.clamp == output_expect.clamp,
              $sformatf(
              "status w (%0d, %0d) clamp %0d, model (%0d, %0d) %0d",
              status_out.coeff.i,
              status_out.coeff.q,
              status_out.clamp,
              output_expect.coeff_i,
              output_expect.coeff_q,
              output_expect.clamp
              ));
          if (output_expect.coeff_i != 0 || output_expect.coeff_q != 0) begin
            corrected_symbols++;
          end
          if (output_expect.clamp) begin
            clamp_events++;
          end
          records[output_expect.pass.channel].push_back(
              '{phase: output_expect.phase, freq: output_expect.freq,
              symbol_i: pass_out.symbol.i, symbol_q: pass_out.symbol.q,
              coeff_i: status_out.coeff.i, coeff_q: status_out.coeff.q, clamp: status_out.clamp
              });
        end else begin
          check(pass_out.symbol == '0, "a pass without a symbol leaves with a nonzero symbol");
        end
      end
    end else begin
      check(!status_out.valid, "status without an output pass");
      check(output_queue.size() == 0 || output_queue[0].cycle + OUTPUT_DELAY != cycle,
            "output pass missing");
    end
  endtask

  // Advance one cycle, check, and clear the inputs
  task automatic next_cycle();
    error_expect_t error_expect;
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      monitor();
    end
    pass_in = '0;
    update_write = '0;
    handoff_write = '0;
    clear = '0;
    error_write = '0;
    if (error_queue.size() != 0 && error_queue[0].cycle + ERROR_DELAY == cycle) begin
      error_expect = error_queue.pop_front();
      error_write  = error_expect.write;
    end

    // Store writes reach the reads of the cycles after they land
    while (store_queue.size() != 0 && store_queue[0].effective <= cycle) begin
      store_value[store_queue[0].channel]   = store_queue[0].value;
      store_handoff[store_queue[0].channel] = !store_queue[0].increment;
      void'(store_queue.pop_front());
    end
  endtask

  // Drive one pass in the current cycle, after any write of the same cycle
  function automatic void drive_pass(input int channel, input bit strobe, input bit drain,
                                     input bit hold, input chan_config_t configuration,
                                     input complex_t symbol, input int error);
    symbol_pass_t pass;
    bit update;
    int coeff_i;
    int coeff_q;
    bit clamp_event;
    update = strobe && !drain;
    check(cycle - last_issue[channel] >= MIN_SPACING, "testbench broke the channel spacing");
    check(cycle - last_clear[channel] >= CLEAR_TO_PASS, "testbench passed too soon after a clear");
    check(error >= QUEUE_WORD_MIN && error <= QUEUE_WORD_MAX,
          "testbench error beyond the queue word");
    last_issue[channel] = cycle;
    pass = '0;
    pass.valid = 1'b1;
    pass.drain = drain;
    pass.strobe = strobe;
    pass.channel = channel_t'(channel);
    pass.sample_count = sample_count_t'($urandom);
    pass.symbol_count = symbol_count_t'(next_count[channel]);
    pass.loop_hold = hold;
    pass.commit_pending = 1'($urandom);
    pass.configuration = symbol_config(gained_config(configuration));
    pass.symbol = symbol;
    pass_in = pass;
    coeff_i = 0;
    coeff_q = 0;
    clamp_event = 1'b0;
    if (update) begin
      model_symbol(channel, next_count[channel], hold, configuration, coeff_i, coeff_q,
                   clamp_event);
      model_errors[channel][next_count[channel]] = error;
      bank_queue.push_back('{cycle: cycle, channel: channel, phase: model_phase[channel],
                           freq: model_freq[channel], coeff_i: coeff_i, coeff_q: coeff_q});
      error_queue.push_back('{cycle: cycle,
                            write: '{
                                valid: 1'b1,
                                channel: channel_t'(channel),
                                symbol_count: symbol_count_t'(next_count[channel]),
                                error: loop_error_t'(error)
                            }
                            });
      next_count[channel] = (next_count[channel] + 1) % 256;
    end
    output_queue.push_back(
        '{cycle: cycle, pass: pass, update: update, phase: model_phase[channel],
        freq: model_freq[channel], coeff_i: coeff_i, coeff_q: coeff_q, clamp: clamp_event,
        symbol: update ? rotate_exact(model_phase[channel], symbol, coeff_i, coeff_q) : '0});
  endfunction

  // Update slot write in the current cycle, whose apply count must lie ahead of the symbol pass
  function automatic void drive_update(input int channel, input update_kind_e kind,
                                       input int payload, input int apply_count,
                                       input int increment_q);
    update_write = '{
        valid: 1'b1,
        channel: channel_t'(channel),
        apply_count: symbol_count_t'(apply_count),
        value: '{kind: kind, payload: UPDATE_PAYLOAD_WIDTH'(payload)},
        increment_q: iq_increment_word_t'(increment_q)
    };
    slot_pending[channel] = 1'b1;
    slot_kind[channel] = kind;
    slot_payload[channel] = payload & 255;
    slot_count[channel] = apply_count % SLOT_COUNTS;
    if (kind == UPDATE_INCREMENT) begin
      store_queue.push_back('{effective: cycle + 1, channel: channel,
                            value: int'($signed(8'(increment_q))) & 4095, increment: 1'b1});
    end
  endfunction

  function automatic void drive_step(input int channel, input int step, input int apply_count);
    drive_update(channel, UPDATE_PHASE_STEP, step + 32 * random_range(0, 7), apply_count,
                 int'($urandom));
  endfunction

  // Frequency handoff into the store, which it reaches one cycle later
  function automatic void drive_handoff(input int channel, input int freq);
    handoff_write = '{valid: 1'b1, channel: channel_t'(channel), freq: freq_t'(freq)};
    store_queue.push_back('{effective: cycle + 2, channel: channel,
                          value: int'(clamp((longint'(freq) + 65536) >>> 17, -2048, 2047)) & 4095,
                          increment: 1'b0});
  endfunction

  // Clear as the ingress does, spaced for the wipes and never with a pass in flight or issued
  function automatic void drive_clear(input int channel);
    check(cycle - last_clear_any > CLEAR_SPAN, "testbench cleared within the clear span");
    check(cycle - last_issue[channel] > IN_FLIGHT_CYCLES,
          "testbench cleared a channel with a pass in flight");
    check(!pass_in.valid, "testbench cleared in a cycle with a pass");
    last_clear[channel] = cycle;
    last_clear_any = cycle;
    clear = '{valid: 1'b1, channel: channel_t'(channel)};
    model_clear(channel);
    records[channel].delete();
  endfunction

  function automatic complex_t random_symbol(input int magnitude);
    real radius;
    real angle;
    complex_t symbol;
    radius = real'($urandom_range(magnitude));
    angle = TWO_PI * real'($urandom) / 4294967296.0;
    symbol.i = signal_t'($rtoi(radius * $cos(angle)));
    symbol.q = signal_t'($rtoi(radius * $sin(angle)));
    return symbol;
  endfunction

  function automatic chan_config_t make_config(input int alpha_mantissa, input int alpha_exponent,
                                               input int beta_mantissa, input int beta_exponent);
    chan_config_t configuration;
    configuration = CONFIG_RESET;
    configuration.phase_alpha = '{mantissa: 3'(alpha_mantissa), exponent: 5'(alpha_exponent)};
    configuration.phase_beta = '{mantissa: 3'(beta_mantissa), exponent: 5'(beta_exponent)};
    return configuration;
  endfunction

  task automatic idle(input int count);
    repeat (count) next_cycle();
  endtask

  task automatic wait_drained();
    idle(ERROR_DELAY + 4);
  endtask

  task automatic clear_channel(input int channel);
    next_cycle();
    while (cycle - last_clear_any <= CLEAR_SPAN || cycle - last_issue[channel] <= IN_FLIGHT_CYCLES)
    begin
      next_cycle();
    end
    drive_clear(channel);
    next_cycle();
  endtask

  // Hand a frequency over and apply it at the symbol offset passes after the next one
  task automatic handoff_apply(input int channel, input int freq, input int offset);
    next_cycle();
    drive_handoff(channel, freq);
    next_cycle();
    drive_update(channel, UPDATE_HANDOFF, int'($urandom), next_count[channel] + offset,
                 int'($urandom));
  endtask

  // Run symbols of one channel at a fixed spacing, with errors down to -error_limit and up to
  // error_limit or the largest queue word
  task automatic run_symbols(input int channel, input int count, input int spacing,
                             input chan_config_t configuration, input int magnitude,
                             input int error_limit);
    for (int index = 0; index < count; index++) begin
      next_cycle();
      drive_pass(channel, 1'b1, 1'b0, 1'b0, configuration, random_symbol(magnitude), random_range(
                 -error_limit, error_limit < QUEUE_WORD_MAX ? error_limit : QUEUE_WORD_MAX));
      idle(spacing - 1);
    end
  endtask

  // CORDIC over random angles and vectors
  task automatic test_rotation();
    chan_config_t configuration;
    $display("tb_derotator: rotation accuracy over random phases and vectors");
    configuration = make_config(7, 0, 0, 0);
    clear_channel(0);
    run_symbols(0, 3000, MIN_SPACING, configuration, 19800, -QUEUE_WORD_MIN);
    run_symbols(0, 500, MIN_SPACING, configuration, 32767, -QUEUE_WORD_MIN);
    wait_drained();
  endtask

  // Constant frequency over long runs
  task automatic test_wrap();
    chan_config_t configuration;
    longint phase_start;
    longint freq_start;
    longint advance;
    int handoffs[3] = '{268369920, -150000000, 1234567};
    $display("tb_derotator: phase wrap with a constant frequency");
    configuration = make_config(0, 0, 0, 0);
    foreach (handoffs[index]) begin
      clear_channel(1);
      handoff_apply(1, handoffs[index], 1);
      idle(2);
      run_symbols(1, 4000, MIN_SPACING + index, configuration, 4096, 0);
      wait_drained();
      phase_start = records[1][1].phase;
      freq_start = records[1][1].freq;
      advance = freq_start >>> 7;
      check(freq_start == clamp((longint'(handoffs[index]) + 65536) >>> 17, -2048, 2047) * 65536,
            "handoff not taken into the integrator");
      for (int symbol = 1; symbol < records[1].size(); symbol++) begin
        check(records[1][symbol].freq == freq_start, "integrator changed without error");
        check(records[1][symbol].phase == ((phase_start + (symbol - 1) * advance) & 24'hFF_FFFF),
              $sformatf("phase after %0d symbols is %0d", symbol, records[1][symbol].phase));
      end
    end

    // Leave a frequency with a fraction, then run without error
    $display("tb_derotator: phase wrap with a fractional frequency");
    clear_channel(1);
    configuration = make_config(0, 0, 5, 20);
    for (int index = 0; index < 12; index++) begin
      next_cycle();
      drive_pass(1, 1'b1, 1'b0, 1'b0, configuration, random_symbol(4096), index < 8 ? 233 : 0);
      idle(MIN_SPACING - 1);
    end
    run_symbols(1, 6000, MIN_SPACING, configuration, 4096, 0);
    wait_drained();
    phase_start = records[1][20].phase;
    freq_start = records[1][20].freq;
    advance = freq_start >>> 7;
    check((freq_start & 127) != 0, "integrator holds no fraction in the wrap test");
    for (int symbol = 20; symbol < records[1].size(); symbol++) begin
      check(records[1][symbol].freq == freq_start, "integrator changed without error");
      check(records[1][symbol].phase == ((phase_start + (symbol - 20) * advance) & 24'hFF_FFFF),
            $sformatf(
            "fractional run: phase after %0d symbols is %0d", symbol, records[1][symbol].phase));
    end
  endtask

  // Drive the integrator into both limits with handoffs, once exactly one past the top
  task automatic test_limits();
    chan_config_t configuration;
    int firsts[3] = '{32'sh7FFF_0000, -32'sh7FFF_0000, 131072};
    longint limit;
    longint sum;
    $display("tb_derotator: integrator limits");
    configuration = make_config(0, 0, 0, 0);
    foreach (firsts[index]) begin
      clear_channel(6);
      for (int handoff = 0; handoff < 2; handoff++) begin
        handoff_apply(
            6, handoff == 0 ? firsts[index] : (index == 1 ? -32'sh7FFF_0000 : 32'sh7FFF_0000), 1);
        idle(2);
        run_symbols(6, 3, MIN_SPACING, configuration, 4096, 0);
      end
      run_symbols(6, 6, MIN_SPACING, configuration, 4096, 0);
      wait_drained();
      // The limits are -2^27 and 2^27 - 1
      limit = index == 1 ? -64'sd134217728 : 64'sd134217727;
      sum   = records[6][3].freq + (index == 1 ? -64'sd2048 : 64'sd2047) * 65536;
      check(records[6][4].freq == limit, $sformatf(
            "integrator reads %0d at its limit", records[6][4].freq));
      check(records[6][4].phase == ((records[6][3].phase + (sum >>> 7)) & 24'hFF_FFFF),
            "the limiting symbol does not advance by the unclamped sum");
      for (int symbol = 5; symbol < records[6].size(); symbol++) begin
        check(records[6][symbol].freq == limit, "integrator left its limit without error");
        check(
            records[6][symbol].phase
              == ((records[6][symbol-1].phase + (limit >>> 7)) & 24'hFF_FFFF),
            "phase does not advance by the clamped frequency");
      end
    end
  endtask

  // One error acts exactly four symbols later at any spacing
  task automatic test_delay();
    chan_config_t configuration;
    int spacings[4] = '{4, 5, 7, 13};
    $display("tb_derotator: loop delay at spacings 4, 5, 7 and 13");
    configuration = make_config(1, 10, 0, 0);
    foreach (spacings[index]) begin
      clear_channel(2);
      for (int symbol = 0; symbol < 16; symbol++) begin
        next_cycle();
        drive_pass(2, 1'b1, 1'b0, 1'b0, configuration, random_symbol(4096), symbol == 5 ? 100 : 0);
        idle(spacings[index] - 1);
      end
      wait_drained();
      for (int symbol = 0; symbol < 16; symbol++) begin
        check(records[2][symbol].phase == (symbol < 9 ? 0 : 1600), $sformatf(
              "spacing %0d: phase of symbol %0d is %0d",
              spacings[index],
              symbol,
              records[2][symbol].phase
              ));
      end
    end
  endtask

  // Updates apply at their exact symbol count, also under hold
  task automatic test_slots();
    chan_config_t configuration;
    int first;
    $display("tb_derotator: update slot application at the apply count");
    configuration = make_config(0, 0, 0, 0);
    for (int hold = 0; hold < 2; hold++) begin
      clear_channel(3);
      first = next_count[3];
      next_cycle();
      drive_handoff(3, 1 << 24);
      next_cycle();
      drive_step(3, 21, first + 3);
      idle(3);
      for (int symbol = 0; symbol < 12; symbol++) begin
        next_cycle();
        drive_pass(3, 1'b1, 1'b0, 1'(hold), configuration, random_symbol(4096), 0);
        idle(MIN_SPACING - 1);
        // Apply the handoff once the step is consumed
        if (symbol == 3) begin
          drive_update(3, UPDATE_HANDOFF, int'($urandom), first + 7, int'($urandom));
        end
      end
      wait_drained();
      for (int symbol = 0; symbol < 12; symbol++) begin
        check(records[3][symbol].freq == (symbol < 7 ? 0 : 128 * 65536), $sformatf(
              "hold %0d: frequency of symbol %0d is %0d", hold, symbol, records[3][symbol].freq));
        check(
            records[3][symbol].phase == (symbol < 3 ? 0 : 21 * 524288)
              + (hold ? 0 : (symbol < 7 ? 0 : (symbol - 6) * 65536)),
            $sformatf("hold %0d: phase of symbol %0d is %0d", hold, symbol, records[3][symbol].phase
            ));
      end
    end
  endtask

  // Drain and non-strobe passes change nothing
  task automatic test_idle_passes();
    chan_config_t configuration;
    $display("tb_derotator: drain and non-strobe passes");
    configuration = make_config(3, 8, 1, 16);
    configuration.iq_enable = 1'b1;
    clear_channel(4);
    run_symbols(4, 20, MIN_SPACING, configuration, 4096, 200);
    next_cycle();
    drive_update(4, UPDATE_INCREMENT, 100, next_count[4] + 1, -77);
    idle(MIN_SPACING - 1);
    run_symbols(4, 4, MIN_SPACING, configuration, 4096, 200);
    for (int index = 0; index < 200; index++) begin
      next_cycle();
      drive_pass(4, 1'($urandom), 1'b1, 1'($urandom), configuration, random_symbol(4096),
                 random_range(QUEUE_WORD_MIN, QUEUE_WORD_MAX));
      idle(MIN_SPACING - 1);
      next_cycle();
      drive_pass(4, 1'b0, 1'($urandom), 1'($urandom), configuration, random_symbol(4096),
                 random_range(QUEUE_WORD_MIN, QUEUE_WORD_MAX));
      idle(MIN_SPACING - 1);
    end
    run_symbols(4, 20, MIN_SPACING, configuration, 4096, 200);
    wait_drained();
    check(
        records[4][records[4].size()-1].coeff_i == 100
          && records[4][records[4].size()-1].coeff_q == -77,
        "idle passes changed the coefficient");
  endtask

  // Walk the coefficient into both limits, zero it with a disabled pass, and check the output
  task automatic test_corrector();
    chan_config_t configuration;
    // One part runs into a limit while the other stays inside
    int increments_i[4] = '{127, -128, 5, -5};
    int increments_q[4] = '{3, -3, 127, -128};
    int steps;
    bit limit_reached;
    $display("tb_derotator: coefficient increments, limits and clamp events");
    configuration = make_config(3, 8, 1, 16);
    configuration.iq_enable = 1'b1;
    foreach (increments_i[direction]) begin
      clear_channel(7);
      run_symbols(7, 2, MIN_SPACING, configuration, 20000, 100);
      // Step at the least lead, one symbol ahead at the four-cycle spacing
      for (steps = 0; steps < 40; steps++) begin
        next_cycle();
        drive_update(7, UPDATE_INCREMENT, increments_i[direction], next_count[7] + 1,
                     increments_q[direction]);
        idle(MIN_SPACING - 1);
        run_symbols(7, 2, MIN_SPACING, configuration, 20000, 100);
      end
      wait_drained();
      limit_reached = direction < 2
          ? records[7][records[7].size()-1].coeff_i == (direction == 0 ? 4095 : -4096)
          : records[7][records[7].size()-1].coeff_q == (direction == 2 ? 4095 : -4096);
      check(limit_reached, $sformatf(
            "coefficient did not reach its limit with increments (%0d, %0d)",
            increments_i[direction],
            increments_q[direction]
            ));
    end

    // An increment due on the first pass after a clear steps the cleared word, which is zero
    clear_channel(7);
    next_cycle();
    drive_update(7, UPDATE_INCREMENT, 120, next_count[7], -120);
    idle(MIN_SPACING - 1);
    run_symbols(7, 3, MIN_SPACING, configuration, 20000, 100);
    wait_drained();
    check(
        records[7][0].coeff_i == 120 && records[7][0].coeff_q == -120
          && records[7][2].coeff_i == 120 && records[7][2].coeff_q == -120,
        "increment on the first pass after a clear did not step a zero coefficient");

    // A disabled pass zeroes w and ignores its increment, and w restarts from zero
    $display("tb_derotator: disabled passes use and write a zero coefficient");
    run_symbols(7, 3, MIN_SPACING, configuration, 20000, 100);
    next_cycle();
    drive_update(7, UPDATE_INCREMENT, 50, next_count[7] + 1, 60);
    idle(MIN_SPACING - 1);
    configuration.iq_enable = 1'b0;
    run_symbols(7, 4, MIN_SPACING, configuration, 20000, 100);
    configuration.iq_enable = 1'b1;
    next_cycle();
    drive_update(7, UPDATE_INCREMENT, -3, next_count[7] + 1, 4);
    idle(MIN_SPACING - 1);
    run_symbols(7, 4, MIN_SPACING, configuration, 20000, 100);
    wait_drained();
    check(
        records[7][records[7].size()-1].coeff_i == -3
          && records[7][records[7].size()-1].coeff_q == 4,
        "coefficient did not restart from zero after a disabled pass");

    // Correct random symbols with coefficients across the whole range
    $display("tb_derotator: corrected symbols against real arithmetic");
    clear_channel(7);
    run_symbols(7, 2, MIN_SPACING, configuration, 32767, LOOP_ERROR_LIMIT);
    for (int block = 0; block < 400; block++) begin
      next_cycle();
      drive_update(7, UPDATE_INCREMENT, random_range(-128, 127), next_count[7] + random_range(1, 3),
                   random_range(-128, 127));
      idle(MIN_SPACING - 1);
      run_symbols(7, 5, MIN_SPACING, configuration, block % 4 == 0 ? 32767 : 23000,
                  LOOP_ERROR_LIMIT);
    end
    wait_drained();
  endtask

  // Random traffic on four channels with updates, hold and idle passes
  task automatic run_mixed(input int cycles, input int alone_channel, input int script_length,
                           input bit others);
    chan_config_t configurations[4];
    chan_config_t configuration;
    int channel;
    int script_index;
    int kind_draw;
    bit strobe;
    bit drain;
    bit hold;
    longint gap[NUM_CHANNELS];
    configurations[0] = make_config(3, 8, 1, 16);
    configurations[1] = make_config(7, 4, 7, 12);
    configurations[2] = make_config(1, 12, 3, 22);
    configurations[3] = make_config(5, 30, 2, 31);
    script_index = 0;
    for (int index = 0; index < NUM_CHANNELS; index++) gap[index] = MIN_SPACING;
    for (int step = 0; step < cycles && script_index < script_length; step++) begin
      next_cycle();
      channel = others ? random_range(0, 3) + 8 : alone_channel;
      if ($urandom_range(3) == 0 || cycle - last_issue[channel] < gap[channel]) begin
        continue;
      end
      gap[channel] = others ? random_range(MIN_SPACING, 9) : MIN_SPACING;
      if (channel == alone_channel) begin
        // Script of the isolated channel, a function of its symbol index only
        configuration = configurations[script_index%4];
        configuration.iq_enable = script_index % 200 < 170;
        drive_pass(channel, 1'b1, 1'b0, script_index % 50 >= 45, configuration,
                   '{i: signal_t'(script_index * 37), q: signal_t'(4000 - script_index * 11)},
                   (script_index * 97) % 301 - 150);
        script_index++;
        next_cycle();
        case (script_index % 20)
          4: drive_step(channel, script_index % 32, next_count[channel] + 2);
          8: drive_handoff(channel, script_index * 100003 - 2000000);
          10: drive_update(channel, UPDATE_HANDOFF, script_index, next_count[channel] + 2, 0);
          14, 17:
          drive_update(channel, UPDATE_INCREMENT, (script_index * 13) % 255 - 127,
                       next_count[channel] + 1, (script_index * 29) % 255 - 127);
          default: ;
        endcase
      end else begin
        strobe = $urandom_range(2) != 0;
        drain = $urandom_range(9) == 0;
        hold = $urandom_range(7) == 0;
        configuration = configurations[channel%4];
        configuration.iq_enable = $urandom_range(7) != 0;
        drive_pass(channel, strobe, drain, hold, configuration, random_symbol(20000), random_range(
                   QUEUE_WORD_MIN, QUEUE_WORD_MAX));
        // Write updates of the other channels at random, keeping the store rules
        if ($urandom_range(7) == 0) begin
          next_cycle();
          kind_draw = random_range(0, 3);
          if (kind_draw == 0) begin
            drive_step(channel, random_range(0, 31), next_count[channel] + random_range(0, 3));
          end else if (kind_draw == 1 && (!slot_pending[channel]
                                          || slot_kind[channel] == UPDATE_PHASE_STEP)) begin
            drive_update(channel, UPDATE_INCREMENT, random_range(-128, 127),
                         next_count[channel] + random_range(1, 3), random_range(-128, 127));
          end else if (kind_draw == 2 && (!slot_pending[channel]
                                          || slot_kind[channel] == UPDATE_PHASE_STEP)) begin
            drive_handoff(channel, int'($urandom));
          end else if (kind_draw == 3 && store_handoff[channel]) begin
            drive_update(channel, UPDATE_HANDOFF, int'($urandom),
                         next_count[channel] + random_range(1, 3), int'($urandom));
          end
        end
      end
    end
    wait_drained();
  endtask

  // The same channel alone and interleaved gives the same results
  task automatic test_isolation();
    record_t alone[$];
    int alone_start;
    int corrected;
    $display("tb_derotator: channel 9 alone and among three others");
    clear_channel(9);
    alone_start = next_count[9];
    run_mixed(200000, 9, 600, 1'b0);
    alone = records[9];
    clear_channel(9);
    for (int other = 8; other < 12; other++) begin
      if (other != 9) clear_channel(other);
    end
    next_count[9] = alone_start;
    run_mixed(2000000, 9, 600, 1'b1);
    check(records[9].size() == alone.size(), "interleaved run has a different symbol count");
    corrected = 0;
    for (int index = 0; index < alone.size() && index < records[9].size(); index++) begin
      check(
          records[9][index].phase == alone[index].phase
            && records[9][index].freq == alone[index].freq
            && records[9][index].symbol_i == alone[index].symbol_i
            && records[9][index].symbol_q == alone[index].symbol_q
            && records[9][index].coeff_i == alone[index].coeff_i
            && records[9][index].coeff_q == alone[index].coeff_q
            && records[9][index].clamp == alone[index].clamp,
          $sformatf("symbol %0d of channel 9 differs between alone and interleaved", index));
      if (alone[index].coeff_i != 0 || alone[index].coeff_q != 0) corrected++;
    end
    check(corrected > alone.size() / 2, "channel 9 ran mostly without a coefficient");
    $display("tb_derotator: %0d symbols of channel 9 compared, %0d with a coefficient",
             alone.size(), corrected);
  endtask

  // Reset in mid-traffic, then a pass in the first cycle after the sweep
  task automatic test_reset();
    chan_config_t configuration;
    $display("tb_derotator: reset in mid-traffic");
    configuration = make_config(3, 8, 1, 16);
    configuration.iq_enable = 1'b1;
    clear_channel(5);
    run_symbols(5, 6, MIN_SPACING, configuration, 4096, LOOP_ERROR_LIMIT);
    next_cycle();
    drive_update(5, UPDATE_INCREMENT, 90, next_count[5] + 1, -90);
    idle(MIN_SPACING - 1);
    run_symbols(5, 8, MIN_SPACING, configuration, 4096, LOOP_ERROR_LIMIT);
    next_cycle();
    rst_n = 1'b0;
    idle(3);
    bank_queue.delete();
    output_queue.delete();
    error_queue.delete();
    store_queue.delete();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_clear(channel);
      records[channel].delete();
    end
    next_cycle();
    rst_n = 1'b1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      last_issue[channel] = -100;
      last_clear[channel] = -100;
    end
    last_clear_any = -100;
    idle(SWEEP_CYCLES);
    drive_pass(5, 1'b1, 1'b0, 1'b0, configuration, random_symbol(4096), 17);
    idle(MIN_SPACING);
    run_symbols(5, 30, MIN_SPACING, configuration, 4096, LOOP_ERROR_LIMIT);
    wait_drained();
    check(records[5].size() == 31, "symbols after reset missing");
    check(records[5][0].coeff_i == 0 && records[5][0].coeff_q == 0,
          "coefficient survived the reset");
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    clamp_events = 0;
    corrected_symbols = 0;
    build_angles();
    rst_n = 1'b0;
    pass_in = '0;
    error_write = '0;
    update_write = '0;
    handoff_write = '0;
    clear = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_clear(channel);
      store_value[channel] = 0;
      next_count[channel]  = int'($urandom_range(255));
      last_issue[channel]  = -100;
      last_clear[channel]  = -100;
    end
    last_clear_any = -100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(SWEEP_CYCLES);

    test_rotation();
    test_wrap();
    test_limits();
    test_delay();
    test_slots();
    test_idle_passes();
    test_corrector();
    test_isolation();
    test_reset();
    check(bank_queue.size() == 0 && output_queue.size() == 0, "expected events left over");
    check(clamp_events >= 8, $sformatf("only %0d clamp events seen", clamp_events));
    check(corrected_symbols >= 2000, $sformatf("only %0d corrected symbols", corrected_symbols));

    $display("tb_derotator: %0d corrected symbols, %0d clamp events", corrected_symbols,
             clamp_events);
    $display("tb_derotator: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
