// Output section unit testbench
module tb_output;
  import jd_pkg::*;

  localparam int K = HOLD_DEPTH;
  localparam int CODE_QPSK = 0;
  localparam int CODE_8PSK = 1;
  localparam int CODE_16QAM = 2;
  localparam int CODE_64QAM = 3;
  localparam longint SNR_TO_POWER = 3;
  localparam longint SNR_TO_HOLD = longint'(SNR_LATENCY);
  localparam longint HOLD_TO_STATUS = 2;
  localparam longint HOLD_TO_ENTRY = longint'(HOLD_LATENCY) + longint'(DEMAPPER_LATENCY);
  localparam longint HOLD_TO_WRITE = 2;
  localparam longint SNR_TO_LAST_WRITE = SNR_TO_HOLD + HOLD_TO_WRITE;
  localparam int SWEEP_CYCLES = NUM_CHANNELS;
  localparam int NOISE_CLEAR_EXPONENT = 12;
  localparam int NOISE_CLEAR_MANTISSA = 0;
  localparam int CLEAR_CHANNEL = 2;
  localparam int FRAME_SYMBOLS = 300;
  localparam int LANES = 4;
  localparam real PI = 3.141592653589793;
  localparam real HARD_MARGIN = 1.0e-4;
  localparam real NOISE_TOLERANCE_DB = 0.5;
  localparam longint NOISE_VALUE_MAX = 64'd4095 << 15;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int BLIND_FIRST = 24;

  typedef struct {
    int i;
    int q;
    bit frame_start;
    bit pilot;
    bit frame_lock;
    bit phase_lock;
    bit parity;
  } held_model_t;

  typedef struct {
    longint        cycle;
    egress_entry_t entry;
    int            constellation;
    real           llr[LLR_COUNT];
    real           margin;
    int            label;
    int            spec_llr[LLR_COUNT];
    int            spec_label;
  } entry_expect_t;

  typedef struct {
    longint         cycle;
    output_status_t status;
  } status_expect_t;

  typedef struct {
    longint      cycle;
    snr_status_t status;
  } snr_expect_t;

  typedef struct {
    longint         cycle;
    power_measure_t power;
  } power_expect_t;

  // Frame position and constellation of one channel
  typedef struct {
    int             position;
    bit             locked;
    constellation_e constellation;
    constellation_e next_constellation;
    int             switch_position;
    int             slip;
    int             drop_position;
    bit             blind;
    constellation_e previous;
    int             apply_position;
    bit             hold_frames;
    bit             held;
  } lane_t;

  logic clk;
  logic rst_n;
  rotated_pass_t rotated_pass;
  frame_flags_t rotated_flags;
  logic phase_lock_y10;
  logic [3:0] phase_lock_delay;
  channel_clear_t clear;
  power_measure_t power;
  output_pass_t snr_pass;
  snr_status_t snr_status;
  logic direct_mode;
  output_pass_t direct_pass;
  output_pass_t hold_input;
  held_pass_t held_pass;
  output_status_t hold_status;
  egress_entry_t entry;

  longint cycle;
  int checks;
  int errors;
  int beats_seen;
  real worst_error[4];

  // Model state per channel
  held_model_t held[NUM_CHANNELS][$];
  bit model_parity[NUM_CHANNELS];
  int model_current[NUM_CHANNELS];
  int model_previous[NUM_CHANNELS];
  int model_slip[NUM_CHANNELS];
  int model_exponent[NUM_CHANNELS];
  int model_mantissa[NUM_CHANNELS];

  entry_expect_t entry_queue[$];
  status_expect_t status_queue[$];
  snr_expect_t snr_queue[$];
  power_expect_t power_queue[$];
  real noise_history[NUM_CHANNELS][$];
  lane_t lanes[NUM_CHANNELS];
  constellation_e blind_expected[NUM_CHANNELS][$];
  bit blind_checked[NUM_CHANNELS];
  int blind_beats;
  longint last_clear_cycle;

  assign hold_input = direct_mode ? direct_pass : snr_pass;

  jd_snr u_snr (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .derotator_snr_pass_s10     (rotated_pass),
      .frame_snr_flags_s10        (rotated_flags),
      .detector_snr_phase_lock_s14(phase_lock_delay[3]),
      .ingress_ctx_clear          (clear),
      .snr_agc_power_s13          (power),
      .snr_hold_pass_s24          (snr_pass),
      .snr_regs_status_s24        (snr_status)
  );

  jd_hold_buffer u_hold (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .snr_hold_pass_s24     (hold_input),
      .ingress_ctx_clear     (clear),
      .hold_demapper_pass_s29(held_pass),
      .hold_regs_status_s26  (hold_status)
  );

  jd_demapper u_demapper (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hold_demapper_pass_s29(held_pass),
      .demapper_egress_entry (entry)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase_lock_delay <= {phase_lock_delay[2:0], phase_lock_y10};
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_output: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $error("watchdog");
      $finish;
    end
  end

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 30) begin
        $display("tb_output: cycle %0d: %s", cycle, message);
      end
    end
  endtask

  // Reference arithmetic
  function automatic int clamp_int(longint value, longint low, longint high);
    if (value < low) return int'(low);
    if (value > high) return int'(high);
    return int'(value);
  endfunction

  function automatic int to_q412(real value);
    return clamp_int(longint'($floor(value * 4096.0 + 0.5)), -32768, 32767);
  endfunction

  function automatic int to_q311(int value);
    return clamp_int((longint'(value) + 1) >>> 1, -8192, 8191);
  endfunction

  function automatic int scale_rom(int index);
    return int'($floor(8388608.0 / (2048.0 + 8.0 * index + 4.0) + 0.5));
  endfunction

  function automatic constellation_e mode_constellation(constellation_mode_e mode);
    case (mode)
      MODE_8PSK: return CONST_8PSK;
      MODE_16QAM: return CONST_16QAM;
      MODE_64QAM: return CONST_64QAM;
      default: return CONST_QPSK;
    endcase
  endfunction

  function automatic bit mode_known(constellation_mode_e mode);
    return mode == MODE_QPSK || mode == MODE_8PSK || mode == MODE_16QAM || mode == MODE_64QAM;
  endfunction

  // Ideal point of a label, unit mean energy
  function automatic void ideal_point(int constellation, int label, output real x, output real y);
    real level_i;
    real level_q;
    case (constellation)
      CODE_QPSK: begin
        x = (label[0] ? -1.0 : 1.0) / $sqrt(2.0);
        y = (label[1] ? -1.0 : 1.0) / $sqrt(2.0);
      end
      CODE_8PSK: begin
        int point;
        point = 0;
        for (int n = 0; n < 8; n++) begin
          if ((n ^ (n >> 1)) == label) point = n;
        end
        x = $cos(point * PI / 4.0);
        y = $sin(point * PI / 4.0);
      end
      CODE_16QAM: begin
        level_i = label[1] ? 3.0 : 1.0;
        level_q = label[3] ? 3.0 : 1.0;
        x = (label[0] ? -level_i : level_i) / $sqrt(10.0);
        y = (label[2] ? -level_q : level_q) / $sqrt(10.0);
      end
      default: begin
        level_i = qam64_level(label[1], label[2]);
        level_q = qam64_level(label[4], label[5]);
        x = (label[0] ? -level_i : level_i) / $sqrt(42.0);
        y = (label[3] ? -level_q : level_q) / $sqrt(42.0);
      end
    endcase
  endfunction

  function automatic real qam64_level(bit outer, bit inner);
    if (!outer) return inner ? 3.0 : 1.0;
    return inner ? 5.0 : 7.0;
  endfunction

  function automatic int label_bits(int constellation);
    case (constellation)
      CODE_QPSK: return 2;
      CODE_8PSK: return 3;
      CODE_16QAM: return 4;
      default: return 6;
    endcase
  endfunction

  // Real-valued max-log LLRs and the nearest label
  function automatic void max_log(int constellation, int symbol_i, int symbol_q, real scale,
                                  output real llr[LLR_COUNT], output int label, output real margin);
    real y_i;
    real y_q;
    real best[2][LLR_COUNT];
    real nearest;
    real second;
    int bits;
    y_i  = real'(symbol_i) / 2048.0;
    y_q  = real'(symbol_q) / 2048.0;
    bits = label_bits(constellation);
    for (int k = 0; k < LLR_COUNT; k++) begin
      best[0][k] = 1.0e30;
      best[1][k] = 1.0e30;
      llr[k] = 0.0;
    end
    nearest = 1.0e30;
    second  = 1.0e30;
    label   = 0;
    for (int point = 0; point < (1 << bits); point++) begin
      real x;
      real y;
      real distance;
      ideal_point(constellation, point, x, y);
      distance = (y_i - x) * (y_i - x) + (y_q - y) * (y_q - y);
      if (distance < nearest) begin
        second  = nearest;
        nearest = distance;
        label   = point;
      end else if (distance < second) begin
        second = distance;
      end
      for (int k = 0; k < bits; k++) begin
        if (distance < best[point[k]][k]) best[point[k]][k] = distance;
      end
    end
    for (int k = 0; k < bits; k++) begin
      llr[k] = scale * (best[1][k] - best[0][k]);
    end
    margin = second - nearest;
  endfunction

  // Integer LLRs
  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic int saturate_llr(longint value);
    return clamp_int(value, -31, 31);
  endfunction

  function automatic void spec_llrs(int constellation, int symbol_i, int symbol_q,
                                    llr_scale_t llr_scale, output int llr[LLR_COUNT],
                                    output int label);
    longint mantissa;
    int exponent;
    longint unit;
    longint level;
    longint scale;
    longint product[2];
    int coordinate[2];
    mantissa = longint'(llr_scale[11:0]);
    exponent = int'(llr_scale[15:12]);
    case (constellation)
      CODE_QPSK: begin
        unit  = 46336;
        level = 370728;
      end
      CODE_8PSK: begin
        unit  = 65536;
        level = 0;
      end
      CODE_16QAM: begin
        unit  = 20736;
        level = 165794;
      end
      default: begin
        unit  = 10112;
        level = 80899;
      end
    endcase
    scale = (mantissa * unit) >> 13;
    coordinate[0] = symbol_i;
    coordinate[1] = symbol_q;
    product[0] = symbol_i * scale;
    product[1] = symbol_q * scale;
    for (int k = 0; k < LLR_COUNT; k++) llr[k] = 0;
    label = 0;
    if (constellation == CODE_8PSK) begin
      longint projection[8];
      longint diagonal_up;
      longint diagonal_down;
      diagonal_up = floor_shift((product[0] + product[1]) * 46341, 8);
      diagonal_down = floor_shift((product[1] - product[0]) * 46341, 8);
      projection = '{
          256 * product[0],
          diagonal_up,
          256 * product[1],
          diagonal_down,
          -256 * product[0],
          -diagonal_up,
          -256 * product[1],
          -diagonal_down
      };
      for (int k = 0; k < 3; k++) begin
        longint best  [2];
        longint value;
        best[0] = -(64'sd1 <<< 62);
        best[1] = -(64'sd1 <<< 62);
        for (int point = 0; point < 8; point++) begin
          int gray;
          gray = point ^ (point >> 1);
          if (projection[point] > best[gray[k]]) best[gray[k]] = projection[point];
        end
        value = best[0] - best[1];
        llr[k] = saturate_llr(floor_shift(value + (64'sd1 <<< (16 + exponent)), 17 + exponent));
        label[k] = value < 0;
      end
      return;
    end
    for (int axis = 0; axis < 2; axis++) begin
      longint b;
      longint t;
      longint values[3];
      int magnitude;
      bit negative;
      negative = coordinate[axis] < 0;
      magnitude = negative ? -coordinate[axis] : coordinate[axis];
      b = 256 * (product[axis] < 0 ? -product[axis] : product[axis]);
      t = scale * level;
      values[0] = b;
      values[1] = 2 * t - b;
      values[2] = 0;
      if (constellation == CODE_16QAM && magnitude >= 1296) values[0] = 2 * b - 2 * t;
      if (constellation == CODE_64QAM) begin
        if (magnitude < 633) values[0] = b;
        else if (magnitude < 1265) values[0] = 2 * b - 2 * t;
        else if (magnitude < 1897) values[0] = 3 * b - 6 * t;
        else values[0] = 4 * b - 12 * t;
        if (magnitude < 633) values[1] = 6 * t - 2 * b;
        else if (magnitude < 1897) values[1] = 4 * t - b;
        else values[1] = 10 * t - 2 * b;
        values[2] = (magnitude < 1265) ? 2 * t - b : b - 6 * t;
      end
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        int rounded;
        rounded = saturate_llr(
            floor_shift(values[bit_index] + (64'sd1 <<< (15 + exponent)), 16 + exponent));
        values[bit_index] = (bit_index == 0 && negative) ? -longint'(rounded) : longint'(rounded);
      end
      case (constellation)
        CODE_QPSK: begin
          llr[axis]   = int'(values[0]);
          label[axis] = negative;
        end
        CODE_16QAM: begin
          llr[2*axis] = int'(values[0]);
          llr[2*axis+1] = int'(values[1]);
          label[2*axis] = negative;
          label[2*axis+1] = magnitude >= 1296;
        end
        default: begin
          llr[3*axis] = int'(values[0]);
          llr[3*axis+1] = int'(values[1]);
          llr[3*axis+2] = int'(values[2]);
          label[3*axis] = negative;
          label[3*axis+1] = magnitude >= 1265;
          label[3*axis+2] = magnitude >= 633 && magnitude < 1897;
        end
      endcase
    end
  endfunction

  // SNR model of one symbol pass
  function automatic longint squared_error(int w_i, int w_q, bit pilot, logic [1:0] pilot_label,
                                           constellation_e constellation);
    int a;
    int b;
    int unit;
    int level_i;
    int level_q;
    bit negative_i;
    bit negative_q;
    longint d_i;
    longint d_q;
    a = (w_i < 0) ? -w_i : w_i;
    b = (w_q < 0) ? -w_q : w_q;
    negative_i = w_i < 0;
    negative_q = w_q < 0;
    unit = 2896;
    level_i = 1;
    level_q = 1;
    if (pilot) begin
      negative_i = pilot_label[0];
      negative_q = pilot_label[1];
    end else begin
      case (constellation)
        CONST_16QAM: begin
          unit = 1295;
          level_i = (a >= 2591) ? 3 : 1;
          level_q = (b >= 2591) ? 3 : 1;
        end
        CONST_64QAM: begin
          unit = 632;
          level_i = qam64_decision(a);
          level_q = qam64_decision(b);
        end
        CONST_8PSK: begin
          if (256 * b < 106 * a) begin
            unit = 4096;
            level_q = 0;
          end else if (256 * a < 106 * b) begin
            unit = 4096;
            level_i = 0;
          end
        end
        default: unit = 2896;
      endcase
    end
    d_i = longint'(unit) * level_i * (negative_i ? -1 : 1);
    d_q = longint'(unit) * level_q * (negative_q ? -1 : 1);
    return (longint'(w_i) - d_i) * (longint'(w_i) - d_i) + (longint'(w_q) - d_q) * (longint'(w_q) - d_q);
  endfunction

  function automatic int qam64_decision(int magnitude);
    if (magnitude <= 1264) return 1;
    if (magnitude <= 2528) return 3;
    if (magnitude <= 3792) return 5;
    return 7;
  endfunction

  function automatic void noise_update(inout int exponent, inout int mantissa, input longint x);
    longint clamped;
    longint value;
    longint next;
    int high;
    longint rounded;
    clamped = (4 * x > NOISE_VALUE_MAX) ? NOISE_VALUE_MAX : 4 * x;
    value = (64'sd2048 + longint'(mantissa)) << exponent;
    next = value + ((clamped - value + 64) >>> 7);
    if (next < 2048) begin
      exponent = 0;
      mantissa = 0;
      return;
    end
    high = 0;
    for (int position = 0; position < 40; position++) begin
      if (next[position]) high = position;
    end
    exponent = high - 11;
    rounded  = (exponent == 0) ? next : (((next >> (exponent - 1)) + 1) >> 1);
    if (rounded == 4096) begin
      exponent++;
      rounded = 2048;
    end
    if (exponent > 15) begin
      exponent = 15;
      rounded  = 4095;
    end
    mantissa = int'(rounded - 2048);
  endfunction

  // Hold buffer, demapper and egress model of one pass at the hold input
  task automatic model_hold(longint input_cycle, output_pass_t pass);
    int channel;
    bit symbol;
    bit drain;
    bit read;
    held_model_t leaving;
    entry_expect_t expected;
    status_expect_t status;
    channel = int'(pass.channel);
    symbol = pass.valid && pass.strobe && !pass.drain;
    drain = pass.valid && pass.drain;
    read = 1'b0;
    if (symbol) begin
      held_model_t incoming;
      if (pass.frame.frame_start) begin
        model_parity[channel] = !model_parity[channel];
        model_previous[channel] = model_current[channel];
        model_slip[channel] = 0;
      end else if (pass.frame.first_payload) begin
        model_slip[channel] = int'(pass.frame.slip);
      end
      model_current[channel] = int'(pass.constellation);
      incoming.i = to_q311(int'(pass.symbol.i));
      incoming.q = to_q311(int'(pass.symbol.q));
      incoming.frame_start = pass.frame.frame_start;
      incoming.pilot = pass.frame.pilot;
      incoming.frame_lock = pass.frame.frame_lock;
      incoming.phase_lock = pass.phase_lock;
      incoming.parity = model_parity[channel];
      if (held[channel].size() == K) begin
        leaving = held[channel].pop_front();
        read = 1'b1;
      end
      held[channel].push_back(incoming);
    end else if (drain) begin
      if (held[channel].size() > 0) begin
        leaving = held[channel].pop_front();
        read = 1'b1;
      end
    end

    if (symbol || drain) begin
      status.cycle = input_cycle + HOLD_TO_STATUS;
      status.status = '{
          valid: 1'b1,
          channel: pass.channel,
          constellation: constellation_e'(model_current[channel]),
          hold_filled: held[channel].size() == K
      };
      status_queue.push_back(status);
    end

    if (!pass.valid) return;
    expected.cycle = input_cycle + HOLD_TO_ENTRY;
    expected.entry = '0;
    expected.entry.retire = 1'b1;
    expected.entry.beat.tdest = pass.channel;
    expected.constellation = 0;
    expected.margin = 0.0;
    expected.label = 0;
    for (int k = 0; k < LLR_COUNT; k++) expected.llr[k] = 0.0;
    if (read) begin
      int  constellation;
      real scale;
      int  exponent;
      int  mantissa;
      if (leaving.pilot) begin
        constellation = CODE_QPSK;
      end else if (leaving.parity == model_parity[channel]) begin
        constellation = model_current[channel];
      end else begin
        constellation = model_previous[channel];
      end
      exponent = int'(pass.llr_scale[15:12]);
      mantissa = int'(pass.llr_scale[11:0]);
      scale = real'(mantissa) * (2.0 ** (3 - exponent)) * 2.0;
      max_log(constellation, leaving.i, leaving.q, scale, expected.llr, expected.label,
              expected.margin);
      spec_llrs(constellation, leaving.i, leaving.q, pass.llr_scale, expected.spec_llr,
                expected.spec_label);
      expected.constellation = constellation;
      expected.entry.beat_valid = 1'b1;
      expected.entry.beat.tuser = '{
          slip: leaving.frame_start ? 3'(model_slip[channel]) : 3'd0,
          frame_lock: leaving.frame_lock,
          phase_lock: leaving.phase_lock,
          constellation: constellation_e'(constellation),
          pilot: leaving.pilot,
          frame_start: leaving.frame_start
      };
    end
    entry_queue.push_back(expected);
  endtask

  // SNR model of one pass at Y10, feeding the hold model
  task automatic model_snr(longint input_cycle, rotated_pass_t pass, frame_flags_t flags,
                           bit phase_lock);
    int channel;
    bit symbol;
    bit drain;
    bit known;
    bit update;
    int exponent;
    int mantissa;
    output_pass_t out;
    constellation_e constellation;
    channel = int'(pass.channel);
    symbol = pass.valid && pass.strobe && !pass.drain;
    drain = pass.valid && pass.drain;
    constellation = mode_constellation(pass.configuration.constellation_mode);
    known = mode_known(pass.configuration.constellation_mode);
    if (pass.configuration.constellation_mode == MODE_BLIND) begin
      constellation = flags.class_constellation;
      known = flags.class_applied;
    end
    update = symbol && flags.frame_lock
        && (flags.pilot || (known && !(flags.class_window || flags.coast)));
    exponent = model_exponent[channel];
    mantissa = model_mantissa[channel];
    if (symbol) begin
      power_expect_t power_expect;
      longint sum;
      sum = longint'(pass.symbol.i) * pass.symbol.i + longint'(pass.symbol.q) * pass.symbol.q;
      power_expect.cycle = input_cycle + SNR_TO_POWER;
      power_expect.power = '{
          valid: 1'b1,
          channel: pass.channel,
          sample_count: pass.sample_count,
          gain_freeze: pass.configuration.gain_freeze,
          gain_target: pass.configuration.gain_target,
          gain_block_code: pass.configuration.gain_block_code,
          frame_lock: flags.frame_lock,
          frame_position: flags.frame_position,
          power: POWER_WIDTH'(((sum >> 14) > 262143) ? 262143 : (sum >> 14))
      };
      power_queue.push_back(power_expect);
    end
    if (update) begin
      noise_update(
          exponent, mantissa, squared_error(
          int'(pass.symbol.i), int'(pass.symbol.q), flags.pilot, flags.pilot_label, constellation));
      model_exponent[channel] = exponent;
      model_mantissa[channel] = mantissa;
    end
    out = '0;
    out.valid = pass.valid;
    out.drain = pass.drain;
    out.strobe = pass.strobe;
    out.channel = pass.channel;
    out.symbol_count = pass.symbol_count;
    out.symbol = pass.symbol;
    out.frame = flags;
    out.phase_lock = phase_lock && symbol;
    out.constellation = constellation;
    if (symbol || drain) begin
      out.llr_scale = {4'(exponent), 12'(scale_rom(mantissa >> 3))};
    end
    if (symbol) begin
      snr_expect_t snr_expect;
      snr_expect.cycle = input_cycle + SNR_TO_HOLD;
      snr_expect.status = '{
          valid: 1'b1,
          channel: pass.channel,
          noise: {1'b0, 4'(exponent), 11'(mantissa)},
          llr_scale: out.llr_scale
      };
      snr_queue.push_back(snr_expect);
      noise_history[channel].push_back(real'(2048 + mantissa) * (2.0 ** (exponent - 26)));
    end
    if (pass.valid) begin
      model_hold(input_cycle + SNR_TO_HOLD, out);
    end
  endtask

  task automatic model_clear(int channel);
    held[channel].delete();
    model_parity[channel] = 1'b0;
    model_current[channel] = 0;
    model_previous[channel] = 0;
    model_slip[channel] = 0;
    model_exponent[channel] = NOISE_CLEAR_EXPONENT;
    model_mantissa[channel] = NOISE_CLEAR_MANTISSA;
  endtask

  // Compare the outputs with the model
  always @(negedge clk) begin
    if (rst_n) begin
      if (entry.retire) begin
        if (entry_queue.size() == 0) begin
          check(1'b0, "egress entry without a pass");
        end else begin
          compare_entry(entry_queue.pop_front());
        end
      end else begin
        check(entry == '0, "idle egress entry not zero");
      end
      if (hold_status.valid) begin
        if (status_queue.size() == 0) begin
          check(1'b0, "hold status without a pass");
        end else begin
          status_expect_t expected;
          expected = status_queue.pop_front();
          check(expected.cycle == cycle, "hold status latency");
          check(hold_status == expected.status, $sformatf(
                "hold status %p, expected %p", hold_status, expected.status));
        end
      end
      if (power.valid) begin
        if (power_queue.size() == 0) begin
          check(1'b0, "power without a symbol");
        end else begin
          power_expect_t expected;
          expected = power_queue.pop_front();
          check(expected.cycle == cycle, "power latency");
          check(power == expected.power, $sformatf("power %p, expected %p", power, expected.power));
        end
      end
      if (snr_status.valid) begin
        if (snr_queue.size() == 0) begin
          check(1'b0, "SNR status without a symbol");
        end else begin
          snr_expect_t expected;
          expected = snr_queue.pop_front();
          check(expected.cycle == cycle, "SNR status latency");
          check(snr_status == expected.status, $sformatf(
                "SNR status %p, expected %p", snr_status, expected.status));
        end
      end
    end
  end

  // Check that a blind beat carries the winner of the frame its symbol was sent in
  always @(negedge clk) begin
    if (rst_n && entry.retire && entry.beat_valid && blind_checked[entry.beat.tdest]) begin
      if (blind_expected[entry.beat.tdest].size() == 0) begin
        check(1'b0, "blind beat without a symbol");
      end else begin
        constellation_e winner;
        winner = blind_expected[entry.beat.tdest].pop_front();
        check(entry.beat.tuser.constellation == winner, $sformatf(
              "blind channel %0d beat demapped as %0d, its frame sent %0d",
              entry.beat.tdest,
              entry.beat.tuser.constellation,
              winner
              ));
        blind_beats++;
      end
    end
  end

  task automatic compare_entry(entry_expect_t expected);
    int bits;
    check(expected.cycle == cycle, $sformatf(
          "entry at cycle %0d, expected %0d", cycle, expected.cycle));
    check(entry.retire && entry.beat_valid == expected.entry.beat_valid, "beat valid");
    check(entry.beat.tdest == expected.entry.beat.tdest, "tdest");
    check(entry.beat.tuser == expected.entry.beat.tuser, $sformatf(
          "tuser %p, expected %p", entry.beat.tuser, expected.entry.beat.tuser));
    check(entry.beat.tdata.reserved == '0, "reserved TDATA bits");
    if (!expected.entry.beat_valid) begin
      check(entry.beat.tdata == '0 && entry.beat.tuser == '0, "data without a beat");
      return;
    end
    beats_seen++;
    bits = label_bits(expected.constellation);
    for (int k = 0; k < LLR_COUNT; k++) begin
      int  actual;
      int  rounded;
      real target;
      actual = int'(signed'(entry.beat.tdata.llr[k]));
      if (k >= bits) begin
        check(actual == 0, "unused LLR not zero");
      end else begin
        target  = expected.llr[k];
        rounded = clamp_int(longint'($floor(target + 0.5)), -31, 31);
        if (target > 32.5 || target < -32.5) begin
          check(actual == rounded, $sformatf("saturated LLR %0d is %0d, real %f", k, actual, target
                ));
        end else begin
          real difference;
          difference = real'(actual) - ((target > 31.0) ? 31.0 : (target < -31.0) ? -31.0 : target);
          if (difference < 0.0) difference = -difference;
          if (difference > worst_error[expected.constellation]) begin
            worst_error[expected.constellation] = difference;
          end
          check(
              actual - rounded <= 1 && rounded - actual <= 1, $sformatf(
              "constellation %0d LLR %0d is %0d, real %f", expected.constellation, k, actual, target
              ));
        end
      end
    end
    if (expected.margin > HARD_MARGIN) begin
      check(int'(entry.beat.tdata.hard) == expected.label, $sformatf(
            "hard %0d, expected %0d (constellation %0d)",
            entry.beat.tdata.hard,
            expected.label,
            expected.constellation
            ));
    end
    check((entry.beat.tdata.hard >> bits) == 0, "unused hard bits not zero");
    check(int'(entry.beat.tdata.hard) == expected.spec_label,
          "hard decision differs from the rule");
    for (int k = 0; k < LLR_COUNT; k++) begin
      check(int'(signed'(entry.beat.tdata.llr[k])) == expected.spec_llr[k], $sformatf(
            "constellation %0d LLR %0d is %0d, the specification gives %0d",
            expected.constellation,
            k,
            signed'(entry.beat.tdata.llr[k]),
            expected.spec_llr[k]
            ));
    end
  endtask

  // Stimulus helpers
  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1000000, 1))) / 1000001.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic complex_t noisy_point(int constellation, int label, real noise);
    real x;
    real y;
    complex_t symbol;
    ideal_point(constellation, label, x, y);
    x = x + gaussian() * $sqrt(noise / 2.0);
    y = y + gaussian() * $sqrt(noise / 2.0);
    symbol.i = signal_t'(to_q412(x));
    symbol.q = signal_t'(to_q412(y));
    return symbol;
  endfunction

  function automatic frame_flags_t lane_flags(int channel);
    frame_flags_t flags;
    int position;
    flags = '0;
    position = lanes[channel].position;

    // Carry an announced constellation in the class fields, as the frame sync does
    if (!lanes[channel].blind) begin
      flags.class_applied = 1'b1;
      flags.class_constellation = lanes[channel].constellation;
    end
    if (!lanes[channel].locked) return flags;
    flags.frame_lock = 1'b1;
    flags.frame_start = position == 0;
    flags.pilot = position < PILOT_LENGTH;
    flags.first_payload = position == PILOT_LENGTH;
    flags.pilot_label = (position < PILOT_LENGTH) ? PILOT_LABELS[position] : 2'd0;
    flags.frame_position = FRAME_COUNT_WIDTH'(position);
    flags.slip = (position == PILOT_LENGTH) ? 3'(lanes[channel].slip) : 3'd0;

    // Mark the window from the first payload symbol until the verdict applies
    if (lanes[channel].blind) begin
      flags.class_window = position >= PILOT_LENGTH && position < lanes[channel].apply_position;
      flags.class_applied = !flags.class_window;
      flags.class_constellation = (position >= lanes[channel].apply_position) ?
          lanes[channel].constellation : lanes[channel].previous;

      // Hold the payload after an ambiguous verdict, keeping the known constellation
      if (lanes[channel].held && position >= lanes[channel].apply_position) begin
        flags.coast = 1'b1;
        flags.class_constellation = lanes[channel].previous;
      end
    end
    return flags;
  endfunction

  // Apply a verdict anywhere from the first payload symbol to the latest position allowed
  function automatic int apply_position();
    if ($urandom_range(3) == 0) return K + PILOT_LENGTH;
    return int'($urandom_range(K + PILOT_LENGTH, PILOT_LENGTH));
  endfunction

  // Advance one channel's frame by one symbol
  function automatic void lane_advance(int channel, bit change_constellation);
    lanes[channel].position++;
    if (lanes[channel].position == FRAME_SYMBOLS) begin
      lanes[channel].position = 0;
      lanes[channel].slip = ($urandom_range(2) == 0) ? int'($urandom_range(7, 1)) : 0;
      if (lanes[channel].blind) begin
        if (!lanes[channel].held) lanes[channel].previous = lanes[channel].constellation;
        lanes[channel].held = lanes[channel].hold_frames && !lanes[channel].held;
        if (change_constellation) begin
          lanes[channel].constellation = constellation_e'($urandom_range(3));
        end
        lanes[channel].apply_position = apply_position();
      end else if (change_constellation) begin
        lanes[channel].next_constellation = constellation_e'($urandom_range(3));
        lanes[channel].switch_position = int'($urandom_range(40));
        lanes[channel].locked = 1'b1;
        lanes[channel].drop_position = ($urandom_range(3) == 0) ? int'($urandom_range(35, 1)) : -1;
      end
    end
    if (lanes[channel].position == lanes[channel].drop_position) begin
      lanes[channel].locked = 1'b0;
    end
    if (lanes[channel].position == lanes[channel].switch_position) begin
      lanes[channel].constellation = lanes[channel].next_constellation;
    end
  endfunction

  function automatic llr_scale_t random_scale();
    int exponent;
    exponent = ($urandom_range(3) == 0) ? int'($urandom_range(3)) : int'($urandom_range(15, 3));
    return {4'(exponent), 12'($urandom_range(4088, 2050))};
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    rotated_pass = '0;
    rotated_flags = '0;
    phase_lock_y10 = 1'b0;
    direct_pass = '0;
    clear = '0;
  endtask

  // Drive one pass at the hold input
  task automatic drive_direct(output_pass_t pass);
    direct_pass = pass;
    model_hold(cycle, pass);
  endtask

  function automatic output_pass_t direct_symbol(int channel);
    output_pass_t pass;
    frame_flags_t flags;
    int constellation;
    int label;
    flags = lane_flags(channel);
    constellation = flags.pilot ? CODE_QPSK : int'(lanes[channel].constellation);
    label = int'($urandom_range((1 << label_bits(constellation)) - 1));
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = 1'b1;
    pass.channel = channel_t'(channel);
    if ($urandom_range(4) == 0) begin
      pass.symbol.i = signal_t'($urandom_range(13000) - 6500);
      pass.symbol.q = signal_t'($urandom_range(13000) - 6500);
    end else begin
      pass.symbol = noisy_point(constellation, label, 10.0 ** (-real'($urandom_range(30)) / 10.0));
    end
    pass.frame = flags;
    pass.phase_lock = 1'(($urandom_range(1)));
    pass.constellation = lanes[channel].constellation;
    pass.llr_scale = random_scale();
    return pass;
  endfunction

  function automatic output_pass_t direct_drain(int channel);
    output_pass_t pass;
    pass = '0;
    pass.valid = 1'b1;
    pass.drain = 1'b1;
    pass.channel = channel_t'(channel);
    pass.constellation = lanes[channel].constellation;
    pass.llr_scale = random_scale();
    return pass;
  endfunction

  task automatic wait_empty();
    repeat (int'(SNR_TO_HOLD + HOLD_TO_ENTRY) + 4) next_cycle();
    check(entry_queue.size() == 0, "entries missing");
    check(status_queue.size() == 0, "hold status missing");
    check(power_queue.size() == 0, "power missing");
    check(snr_queue.size() == 0, "SNR status missing");
    entry_queue.delete();
    status_queue.delete();
    power_queue.delete();
    snr_queue.delete();
  endtask

  // Four channels in adjacent cycles, each lane every fourth cycle
  task automatic run_direct(int symbols, int first_channel, int drain_channel, int drains,
                            int clear_channel = -1, int clear_symbol = -1);
    int sent[LANES];
    int drained;
    bit cleared;
    drained = 0;
    cleared = 1'b0;
    for (int lane = 0; lane < LANES; lane++) sent[lane] = 0;
    while (sent[0] < symbols || sent[1] < symbols || sent[2] < symbols || sent[3] < symbols
           || drained < drains) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int channel;
        channel = first_channel + lane;
        next_cycle();

        // Clear in the channel's own slot, which carries no pass
        if (channel == clear_channel && !cleared && sent[lane] == clear_symbol) begin
          present_clear(channel);
          cleared = 1'b1;
        end else if (channel == drain_channel && drained < drains) begin
          drive_direct(direct_drain(channel));
          drained++;
        end else if (sent[lane] < symbols) begin
          if ($urandom_range(9) == 0) begin
            output_pass_t idle;
            idle = '0;
            idle.valid = 1'b1;
            idle.channel = channel_t'(channel);
            drive_direct(idle);
          end else begin
            drive_direct(direct_symbol(channel));
            lane_advance(channel, 1'b1);
            sent[lane]++;
          end
        end
      end
    end
  endtask

  task automatic present_clear(int channel);
    check(cycle - last_clear_cycle > longint'(CLEAR_SPAN), $sformatf(
          "clear of channel %0d %0d cycles after the last", channel, cycle - last_clear_cycle));
    clear = '{valid: 1'b1, channel: channel_t'(channel)};
    model_clear(channel);
    last_clear_cycle = cycle;
  endtask

  task automatic send_clear(int channel);
    next_cycle();
    present_clear(channel);
  endtask

  // Hold every access until the banks have swept their rows
  task automatic wait_sweep();
    repeat (SWEEP_CYCLES) next_cycle();
  endtask

  task automatic test_direct();
    $display("tb_output: LLRs, delay and slips on four channels in adjacent cycles");
    for (int channel = 0; channel < LANES; channel++) begin
      lanes[channel] = '{
          position: int'($urandom_range(FRAME_SYMBOLS - 1)),
          locked: 1'b1,
          constellation: constellation_e'(channel),
          next_constellation: constellation_e'(channel),
          switch_position: -1,
          slip: 2,
          drop_position: -1,
          blind: 1'b0,
          previous: CONST_QPSK,
          apply_position: 0,
          hold_frames: 1'b0,
          held: 1'b0
      };
    end
    run_direct(1500, 0, -1, 0);
    wait_empty();
    $display("tb_output: %0d beats so far, worst LLR error %f %f %f %f LSB", beats_seen,
             worst_error[0], worst_error[1], worst_error[2], worst_error[3]);
  endtask

  task automatic test_clear();
    $display("tb_output: fill suppression after a channel clear");
    send_clear(CLEAR_CHANNEL);
    run_direct(K + 40, 0, -1, 0);
    wait_empty();
    $display("tb_output: clear of channel %0d between passes of the other three", CLEAR_CHANNEL);
    run_direct(K + 40, 0, -1, 0, CLEAR_CHANNEL, 20);
    wait_empty();
  endtask

  task automatic test_drain();
    int beats_before;
    $display("tb_output: K drain passes on channel 1, then more");
    beats_before = beats_seen;
    run_direct(0, 0, 1, K + 5);
    wait_empty();
    check(beats_seen - beats_before == K, $sformatf(
          "drain emitted %0d beats", beats_seen - beats_before));
    check(held[1].size() == 0, "model buffer not empty after the drain");
    $display("tb_output: partial drain of channel 3 and restart of its symbols");
    run_direct(0, 0, 3, 50);
    run_direct(K + 80, 0, -1, 0);
    wait_empty();
  endtask

  // Full chain from Y10 with synthetic noise
  task automatic test_noise();
    localparam int NOISE_LANES = 7;
    localparam int NOISE_CLEAR_COUNT = 1000;
    localparam int NOISE_HOLD_ROUNDS = int'(SNR_TO_LAST_WRITE) / NOISE_LANES;
    constellation_mode_e modes[NOISE_LANES];
    real noise[NOISE_LANES];
    int symbols;
    int held_symbols;
    $display("tb_output: noise estimate on synthetic input through the whole chain");
    modes = '{MODE_QPSK, MODE_8PSK, MODE_16QAM, MODE_64QAM, MODE_BLIND, MODE_QPSK, MODE_BLIND};
    noise = '{
        10.0 ** (-1.2),
        10.0 ** (-1.8),
        10.0 ** (-2.2),
        10.0 ** (-2.8),
        10.0 ** (-2.2),
        10.0 ** (-2.0),
        10.0 ** (-2.2)
    };
    direct_mode = 1'b0;
    held_symbols = 0;
    for (int lane = 0; lane < NOISE_LANES; lane++) begin
      int channel;
      channel = 8 + lane;
      lanes[channel] = '{
          position: int'($urandom_range(FRAME_SYMBOLS - 1)),
          locked: lane != 5,
          constellation: modes[lane] == MODE_BLIND ? CONST_16QAM : mode_constellation(modes[lane]),
          next_constellation: mode_constellation(modes[lane]),
          switch_position: -1,
          slip: 0,
          drop_position: -1,
          blind: modes[lane] == MODE_BLIND,
          previous: CONST_QPSK,
          apply_position: apply_position(),
          hold_frames: lane == 6,
          held: 1'b0
      };
      noise_history[channel].delete();
    end
    symbols = 3000;
    for (int count = 0; count < symbols; count++) begin
      for (int lane = 0; lane < NOISE_LANES; lane++) begin
        int channel;
        frame_flags_t flags;
        rotated_pass_t pass;
        int constellation;
        int label;
        channel = 8 + lane;
        next_cycle();

        // Idle the first lane until its last pass has written both banks, then clear it
        if (lane == 0 && count >= NOISE_CLEAR_COUNT - NOISE_HOLD_ROUNDS
            && count <= NOISE_CLEAR_COUNT) begin
          if (count == NOISE_CLEAR_COUNT) present_clear(channel);
          continue;
        end

        flags = lane_flags(channel);
        constellation = flags.pilot ? CODE_QPSK : int'(lanes[channel].constellation);
        label = flags.pilot ? int'(flags.pilot_label) :
            int'($urandom_range((1 << label_bits(constellation)) - 1));
        pass = '0;
        pass.valid = 1'b1;
        pass.strobe = 1'b1;
        pass.channel = channel_t'(channel);
        pass.sample_count = sample_count_t'($urandom_range(255));
        pass.symbol_count = symbol_count_t'(count);
        pass.configuration = rotated_config(symbol_config(gained_config(CONFIG_RESET)));
        pass.configuration.constellation_mode = modes[lane];
        pass.configuration.gain_target = 8'($urandom_range(255));
        pass.configuration.gain_block_code = 3'($urandom_range(7));
        pass.configuration.gain_freeze = 1'($urandom_range(1));
        pass.symbol = noisy_point(constellation, label, noise[lane]);
        rotated_pass = pass;
        rotated_flags = flags;
        phase_lock_y10 = 1'($urandom_range(1));
        model_snr(cycle, pass, flags, phase_lock_y10);
        lane_advance(channel, 1'b0);
        if (flags.coast) held_symbols++;
      end
    end
    wait_empty();
    for (int lane = 0; lane < NOISE_LANES; lane++) begin
      int  channel;
      real mean;
      real error_db;
      int  first;
      channel = 8 + lane;
      mean = 0.0;
      first = noise_history[channel].size() - 1024;
      for (int index = first; index < noise_history[channel].size(); index++) begin
        mean += noise_history[channel][index];
      end
      mean = mean / 1024.0;
      error_db = 10.0 * $log10(mean / noise[lane]);
      $display("tb_output: mode %0d set noise %f, estimate %f (%f dB)", modes[lane], noise[lane],
               mean, error_db);
      if (lane < 5) begin
        check(error_db < NOISE_TOLERANCE_DB && error_db > -NOISE_TOLERANCE_DB,
              "noise estimate outside 0.5 dB");
      end
    end
    $display("tb_output: %0d held payload symbols left the noise estimate alone", held_symbols);
    check(held_symbols > 0, "no held payload in the noise test");
    direct_mode = 1'b1;
  endtask

  // Blind channels whose winner changes at frame boundaries
  task automatic test_blind();
    $display("tb_output: blind channels with a new winner in every frame");
    direct_mode = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int channel;
      channel = BLIND_FIRST + lane;
      lanes[channel] = '{
          position: 0,
          locked: 1'b1,
          constellation: constellation_e'($urandom_range(3)),
          next_constellation: CONST_QPSK,
          switch_position: -1,
          slip: 0,
          drop_position: -1,
          blind: 1'b1,
          previous: CONST_QPSK,
          apply_position: lane == 0 ? K + PILOT_LENGTH : apply_position(),
          hold_frames: 1'b0,
          held: 1'b0
      };
      blind_expected[channel].delete();
      blind_checked[channel] = 1'b1;
    end
    for (int count = 0; count < 6 * FRAME_SYMBOLS; count++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int channel;
        frame_flags_t flags;
        rotated_pass_t pass;
        int constellation;
        int label;
        channel = BLIND_FIRST + lane;
        next_cycle();
        flags = lane_flags(channel);
        constellation = flags.pilot ? CODE_QPSK : int'(lanes[channel].constellation);
        label = flags.pilot ? int'(flags.pilot_label) :
            int'($urandom_range((1 << label_bits(constellation)) - 1));
        pass = '0;
        pass.valid = 1'b1;
        pass.strobe = 1'b1;
        pass.channel = channel_t'(channel);
        pass.symbol_count = symbol_count_t'(count);
        pass.configuration = rotated_config(symbol_config(gained_config(CONFIG_RESET)));
        pass.configuration.constellation_mode = MODE_BLIND;
        pass.symbol =
            noisy_point(constellation, label, 10.0 ** (-real'($urandom_range(30, 15)) / 10.0));
        rotated_pass = pass;
        rotated_flags = flags;
        phase_lock_y10 = 1'($urandom_range(1));
        model_snr(cycle, pass, flags, phase_lock_y10);
        blind_expected[channel].push_back(flags.pilot ? CONST_QPSK : lanes[channel].constellation);
        lane_advance(channel, 1'b1);
      end
    end
    wait_empty();
    for (int lane = 0; lane < LANES; lane++) begin
      check(blind_expected[BLIND_FIRST+lane].size() == K, $sformatf(
            "blind channel %0d still holds %0d symbols, not K",
            BLIND_FIRST + lane,
            blind_expected[BLIND_FIRST+lane].size()
            ));
      blind_checked[BLIND_FIRST+lane] = 1'b0;
    end
    $display("tb_output: %0d blind beats carried their frame's winner", blind_beats);
    direct_mode = 1'b1;
  endtask

  // Coordinates on and next to every decision threshold
  function automatic signal_t boundary_value(bit at_hold);
    int hold_values[10];
    int snr_values [16];
    int value;
    hold_values = '{0, 1, 632, 633, 1264, 1265, 1295, 1296, 1896, 1897};
    snr_values = '{
        0,
        1,
        1264,
        1265,
        2528,
        2529,
        2590,
        2591,
        3792,
        3793,
        2560,
        1059,
        1060,
        1061,
        2896,
        4096
    };
    if (at_hold) begin
      value = 2 * hold_values[$urandom_range(9)] + int'($urandom_range(2)) - 1;
    end else begin
      value = snr_values[$urandom_range(15)];
    end
    return signal_t'(($urandom_range(1) == 1) ? -value : value);
  endfunction

  task automatic test_boundaries();
    $display("tb_output: symbols on the decision thresholds at the demapper");
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[16+lane] = '{
          position: int'($urandom_range(FRAME_SYMBOLS - 1)),
          locked: 1'b1,
          constellation: constellation_e'(lane),
          next_constellation: constellation_e'(lane),
          switch_position: -1,
          slip: 0,
          drop_position: -1,
          blind: 1'b0,
          previous: CONST_QPSK,
          apply_position: 0,
          hold_frames: 1'b0,
          held: 1'b0
      };
    end
    for (int count = 0; count < K + 400; count++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        output_pass_t pass;
        next_cycle();
        pass = direct_symbol(16 + lane);
        pass.symbol.i = boundary_value(1'b1);
        pass.symbol.q = boundary_value(1'b1);
        drive_direct(pass);
        lane_advance(16 + lane, 1'b0);
      end
    end
    wait_empty();

    $display("tb_output: symbols on the decision thresholds at the SNR unit");
    direct_mode = 1'b0;
    for (int count = 0; count < 400; count++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int channel;
        rotated_pass_t pass;
        frame_flags_t flags;
        channel = 16 + lane;
        next_cycle();
        flags = lane_flags(channel);
        pass = '0;
        pass.valid = 1'b1;
        pass.strobe = 1'b1;
        pass.channel = channel_t'(channel);
        pass.configuration = rotated_config(symbol_config(gained_config(CONFIG_RESET)));
        pass.configuration.constellation_mode = constellation_mode_e'(lane + 1);
        pass.symbol.i = boundary_value(1'b0);
        pass.symbol.q = boundary_value(1'b0);
        rotated_pass = pass;
        rotated_flags = flags;
        model_snr(cycle, pass, flags, 1'b0);
        lane_advance(channel, 1'b0);
      end
    end
    wait_empty();
    direct_mode = 1'b1;
  endtask

  // Reset in mid-traffic and send a pass in the first cycle after the sweep
  task automatic test_reset();
    output_pass_t first;
    int first_channel;
    $display("tb_output: reset in mid-traffic, then a pass of the last row right after the sweep");
    first_channel = NUM_CHANNELS - LANES;
    for (int channel = first_channel; channel < NUM_CHANNELS; channel++) begin
      lanes[channel] = lanes[channel-first_channel];
    end
    run_direct(40, first_channel, -1, 0);
    next_cycle();
    rst_n = 1'b0;
    repeat (3) next_cycle();
    entry_queue.delete();
    status_queue.delete();
    power_queue.delete();
    snr_queue.delete();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_clear(channel);
    end
    rst_n = 1'b1;
    wait_sweep();
    first = direct_symbol(NUM_CHANNELS - 1);
    drive_direct(first);
    lane_advance(NUM_CHANNELS - 1, 1'b1);
    run_direct(K + 20, first_channel, -1, 0);
    wait_empty();
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    beats_seen = 0;
    blind_beats = 0;
    last_clear_cycle = -longint'(CLEAR_SPAN) - 1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) blind_checked[channel] = 1'b0;
    for (int index = 0; index < 4; index++) worst_error[index] = 0.0;
    rst_n = 1'b0;
    direct_mode = 1'b1;
    rotated_pass = '0;
    rotated_flags = '0;
    phase_lock_y10 = 1'b0;
    direct_pass = '0;
    clear = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_clear(channel);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_sweep();

    test_direct();
    test_clear();
    test_drain();
    test_noise();
    test_blind();
    test_direct();
    test_boundaries();
    test_reset();

    $display("tb_output: worst LLR error QPSK %f, 8PSK %f, 16-QAM %f, 64-QAM %f LSB",
             worst_error[0], worst_error[1], worst_error[2], worst_error[3]);
    $display("tb_output: %0d beats, %0d checks, %0d failed", beats_seen, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
