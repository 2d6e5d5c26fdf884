// I/Q imbalance corrector scenarios

localparam logic [31:0] EVENT_IQ_CLAMP = 32'h80;

// Coefficient range and increment limit, in units of 2^-14
localparam int IQ_COEFF_MIN = -4096;
localparam int IQ_COEFF_MAX = 4095;
localparam int IQ_INCREMENT_MAX = 127;
localparam real IQ_COEFF_SCALE = 16384.0;
localparam real IQ_COEFF_RANGE = 0.25;

// Residual image of a converged corrector, in dB under the wanted term
localparam real IQ_RESIDUAL_TARGET_DB = -35.0;

// Improvement a corrector that adapts for a few frames must show over no correction
localparam real IQ_IMPROVEMENT_DB = 3.0;

// Transmitted frame positions of the coefficient reads, and the span in which w must be constant.
// The receiver lags the plant's sample count by about eight symbols, so a read lands there.
localparam int IQ_POLL_POSITIONS[2] = '{400, 1300};
localparam int IQ_POLL_EARLIEST = 40;
localparam int IQ_POLL_LATEST = 1460;

// Symbols a silenced pilot block is widened by on each side, and symbols after a restart
localparam int IQ_MUTE_MARGIN = 4;
localparam int IQ_RESTART_SYMBOLS = 16;

// Reads of every watched channel, the first poll position of each frame
int iq_log = 0;
int iq_watched[$];
int iq_next_frame[NUM_CHANNELS];
int iq_next_index[NUM_CHANNELS];
int iq_frames[NUM_CHANNELS][$];
logic [31:0] iq_words[NUM_CHANNELS][$];
int iq_word_breaks[NUM_CHANNELS][$];

// Restarts and resets of a channel, so reads across one are not compared
int iq_breaks[NUM_CHANNELS];

// Frames whose update must keep w, read zero or move w, with the reason for coverage
int iq_keep_frames[NUM_CHANNELS][$];
int iq_keep_reasons[NUM_CHANNELS][$];
int iq_zero_frames[NUM_CHANNELS][$];
int iq_zero_reasons[NUM_CHANNELS][$];
int iq_move_frames[NUM_CHANNELS][$];
int iq_move_reasons[NUM_CHANNELS][$];

function automatic logic [13:0] iq_coeff_address(input int channel);
  return IQ_COEFF_BASE + 14'(4 * channel);
endfunction

function automatic int iq_part_re(input logic [31:0] word);
  return int'($signed(word[15:0]));
endfunction

function automatic int iq_part_im(input logic [31:0] word);
  return int'($signed(word[31:16]));
endfunction

// Mode word of an announced or blind channel with the corrector fields. Announced QAM channels
// take full decisions, because with hierarchical decisions the adaptation waits for phase lock.
function automatic logic [31:0] iq_mode_word(input int constellation, input bit blind,
                                             input bit enable, input bit hold, input int rate);
  logic [31:0] mode;
  mode = blind ? mode_word(MODE_BLIND, 0) : mode_word(constellation + 1, 0);
  return mode | iq_mode_bits(enable, hold, rate);
endfunction

// Open the read log of the scenario
task automatic iq_begin();
  iq_log = $fopen({run_dir, "/iq.log"}, "w");
  if (iq_log == 0) $fatal(1, "cannot write %s/iq.log", run_dir);
  $fdisplay(iq_log, "# channel frame position cycle word w_re w_im residual_db");
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    iq_breaks[c] = 0;
    iq_next_frame[c] = 0;
    iq_next_index[c] = 0;
  end
endtask

// Carrier whose frames start at the same symbol as on every other channel of the scenario
function automatic tb_carrier iq_carrier(input int channel, input int first_constellation,
                                         input real esn0);
  tb_carrier carrier;
  carrier = make_carrier(channel, plusarg_real("rate", 100.0), first_constellation);
  carrier.esn0_db = esn0;
  carrier.frame_offset = plusarg_int("frame_offset", 1200);
  return carrier;
endfunction

// Terms of the loop's frame. The phase loop locks on the wanted term, which puts mu on the real
// axis, so there mu is |mu| and the image is nu e^(-j arg mu). The corrector's target is then
// w = nu e^(-j arg mu) / |mu|, and the residual image of a w is
// |nu e^(-j arg mu) - w |mu||^2 / ||mu| - w conj(nu e^(-j arg mu))|^2.
function automatic void iq_loop_terms(input tb_carrier carrier, output real wanted,
                                      output real image_re, output real image_im);
  real mu_re;
  real mu_im;
  real nu_re;
  real nu_im;
  carrier.imbalance_terms(mu_re, mu_im, nu_re, nu_im);
  wanted   = $sqrt(mu_re * mu_re + mu_im * mu_im);
  image_re = (nu_re * mu_re + nu_im * mu_im) / wanted;
  image_im = (nu_im * mu_re - nu_re * mu_im) / wanted;
endfunction

function automatic void iq_target(input tb_carrier carrier, output real w_re, output real w_im);
  real wanted;
  real image_re;
  real image_im;
  iq_loop_terms(carrier, wanted, image_re, image_im);
  w_re = image_re / wanted;
  w_im = image_im / wanted;
endfunction

function automatic real iq_residual_db(input tb_carrier carrier, input logic [31:0] word);
  real wanted;
  real image_re;
  real image_im;
  real w_re;
  real w_im;
  real left_re;
  real left_im;
  real kept_re;
  real kept_im;
  real power;
  iq_loop_terms(carrier, wanted, image_re, image_im);
  w_re = real'(iq_part_re(word)) / IQ_COEFF_SCALE;
  w_im = real'(iq_part_im(word)) / IQ_COEFF_SCALE;
  left_re = image_re - w_re * wanted;
  left_im = image_im - w_im * wanted;
  kept_re = wanted - (w_re * image_re + w_im * image_im);
  kept_im = w_re * image_im - w_im * image_re;
  power = left_re * left_re + left_im * left_im;
  if (power < 1.0e-30) return -300.0;
  return 10.0 * $log10(power / (kept_re * kept_re + kept_im * kept_im));
endfunction

// Read IQ_COEFF and check that both parts are 13-bit values sign-extended to 16 bits
task automatic read_coefficient(input int channel, output logic [31:0] word);
  read_register(iq_coeff_address(channel), word);
  if (word[15:12] != {4{word[12]}} || word[31:28] != {4{word[28]}})
    fail($sformatf(
         "channel %0d: IQ_COEFF reads %08x, a part is not a sign-extended 13-bit value",
         channel,
         word
         ));
endtask

// Expect the update of a frame to keep w, or w to read zero in a frame
function automatic void iq_expect_keep(input int channel, input int frame, input int reason);
  iq_keep_frames[channel].push_back(frame);
  iq_keep_reasons[channel].push_back(reason);
endfunction

function automatic void iq_expect_zero(input int channel, input int frame, input int reason);
  iq_zero_frames[channel].push_back(frame);
  iq_zero_reasons[channel].push_back(reason);
endfunction

function automatic void iq_expect_move(input int channel, input int frame, input int reason);
  iq_move_frames[channel].push_back(frame);
  iq_move_reasons[channel].push_back(reason);
endfunction

function automatic int iq_keep_reason(input int channel, input int frame);
  foreach (iq_keep_frames[channel][i])
  if (iq_keep_frames[channel][i] == frame) return iq_keep_reasons[channel][i];
  return -1;
endfunction

function automatic int iq_zero_reason(input int channel, input int frame);
  foreach (iq_zero_frames[channel][i])
  if (iq_zero_frames[channel][i] == frame) return iq_zero_reasons[channel][i];
  return -1;
endfunction

function automatic int iq_move_reason(input int channel, input int frame);
  foreach (iq_move_frames[channel][i])
  if (iq_move_frames[channel][i] == frame) return iq_move_reasons[channel][i];
  return -1;
endfunction

// Mark a restart or reset, across which reads are not compared
function automatic void iq_break(input int channel);
  iq_breaks[channel]++;
endfunction

// Word of the first read in a frame
function automatic bit iq_word_at(input int channel, input int frame, output logic [31:0] word);
  word = '0;
  foreach (iq_frames[channel][i]) begin
    if (iq_frames[channel][i] == frame) begin
      word = iq_words[channel][i];
      return 1;
    end
  end
  return 0;
endfunction

// Larger move of the two parts between two words
function automatic int iq_step(input logic [31:0] word, input logic [31:0] earlier);
  int step_re;
  int step_im;
  step_re = iq_part_re(word) - iq_part_re(earlier);
  step_im = iq_part_im(word) - iq_part_im(earlier);
  if (step_re < 0) step_re = -step_re;
  if (step_im < 0) step_im = -step_im;
  return step_re > step_im ? step_re : step_im;
endfunction

// Check the first read of a frame against the read of the frame before
function automatic void iq_check_update(input int channel, input int frame,
                                        input logic [31:0] word);
  int last;
  int keep;
  int zero;
  int move;
  int update;
  bit previous;
  logic [31:0] earlier;
  last = iq_frames[channel].size() - 1;
  previous = last >= 0 && iq_frames[channel][last] == frame - 1 &&
      iq_word_breaks[channel][last] == iq_breaks[channel];
  earlier = previous ? iq_words[channel][last] : '0;
  keep = iq_keep_reason(channel, frame);
  zero = iq_zero_reason(channel, frame);
  move = iq_move_reason(channel, frame);
  update = -1;

  // Check the expectations of the scenario
  if (zero >= 0) begin
    if (word != 32'h0)
      fail($sformatf(
           "channel %0d frame %0d: IQ_COEFF reads %08x, zero expected", channel, frame, word));
    else update = zero;
  end
  if (keep >= 0) begin
    if (!previous)
      fail($sformatf(
           "channel %0d frame %0d: no read of the frame before to show that w was kept",
           channel,
           frame
           ));
    else if (word != earlier)
      fail($sformatf(
           "channel %0d frame %0d: IQ_COEFF moved from %08x to %08x, the update must be dropped",
           channel,
           frame,
           earlier,
           word
           ));
    else update = keep;
  end
  if (move >= 0) begin
    if (!previous)
      fail($sformatf(
           "channel %0d frame %0d: no read of the frame before to show that w moved", channel, frame
           ));
    else if (word == earlier)
      fail($sformatf(
           "channel %0d frame %0d: IQ_COEFF stayed at %08x, the update must be applied",
           channel,
           frame,
           word
           ));
    else update = move;
  end

  // An update moves each part by at most the increment limit, unless a disabled pass zeroes w
  if (previous && word != 32'h0) begin
    if (iq_step(word, earlier) > IQ_INCREMENT_MAX)
      fail($sformatf(
           "channel %0d frame %0d: IQ_COEFF moved from %08x to %08x, more than %0d in a part",
           channel,
           frame,
           earlier,
           word,
           IQ_INCREMENT_MAX
           ));
  end
  if (previous && keep < 0 && zero < 0 && move < 0 && word != earlier) update = COVER_IQ_APPLIED;
  cover_iq_read(channel, update, word);
endfunction

// Read IQ_COEFF of a channel at a poll position of a frame
task automatic iq_read(input int channel, input int frame, input int index);
  tb_carrier carrier;
  logic [31:0] word;
  logic [31:0] first;
  longint position;
  int breaks;
  breaks  = iq_breaks[channel];
  carrier = u_channelizer.carriers[channel];
  read_coefficient(channel, word);
  position = u_channelizer.accepted[channel] / 2 - symbol_at(carrier, frame, 0);
  $fdisplay(iq_log, "%0d %0d %0d %0d %08x %0d %0d %0.2f", channel, frame, position, cycle, word,
            iq_part_re(word), iq_part_im(word), iq_residual_db(carrier, word));
  if (position < IQ_POLL_EARLIEST || position > IQ_POLL_LATEST) begin
    fail($sformatf(
         "channel %0d: IQ_COEFF of frame %0d read at position %0d, outside %0d to %0d",
         channel,
         frame,
         position,
         IQ_POLL_EARLIEST,
         IQ_POLL_LATEST
         ));
    return;
  end

  // Expect w to stay from one read of a frame to the next, because it changes only at position 36
  if (index == 0) begin
    iq_check_update(channel, frame, word);
    iq_frames[channel].push_back(frame);
    iq_words[channel].push_back(word);
    iq_word_breaks[channel].push_back(breaks);
  end else if (!iq_word_at(channel, frame, first)) begin
    return;
  end else if (iq_word_breaks[channel][iq_frames[channel].size()-1] == breaks && first != word) begin
    fail($sformatf(
         "channel %0d frame %0d: IQ_COEFF reads %08x at position %0d and %08x earlier in the frame",
         channel,
         frame,
         word,
         position,
         first
         ));
  end
endtask

// Sample count of a channel's next poll position
function automatic longint iq_next_sample(input int channel);
  return sample_at(
      u_channelizer.carriers[channel],
      iq_next_frame[channel],
      IQ_POLL_POSITIONS[iq_next_index[channel]]
  );
endfunction

// Poll a channel from its next poll position on
function automatic void iq_watch(input int channel);
  iq_watched.push_back(channel);
  iq_next_frame[channel] = 0;
  iq_next_index[channel] = 0;
  while (iq_next_sample(channel) <= u_channelizer.accepted[channel]) iq_advance(channel);
endfunction

function automatic void iq_advance(input int channel);
  iq_next_index[channel]++;
  if (iq_next_index[channel] == $size(IQ_POLL_POSITIONS)) begin
    iq_next_index[channel] = 0;
    iq_next_frame[channel]++;
  end
endfunction

// Read every watched channel at its poll positions, in the order the channels reach them, until
// each has reached a frame position
task automatic iq_run_to(input int frame, input int position);
  int best;
  int channel;
  longint target;
  longint best_target;
  forever begin
    best = -1;
    best_target = 0;
    foreach (iq_watched[k]) begin
      channel = iq_watched[k];
      target  = iq_next_sample(channel);
      if (target >= sample_at(u_channelizer.carriers[channel], frame, position)) continue;
      if (best < 0 || target < best_target) begin
        best = channel;
        best_target = target;
      end
    end
    if (best < 0) break;
    wait_samples(best, best_target);
    iq_read(best, iq_next_frame[best], iq_next_index[best]);
    iq_advance(best);
  end
  foreach (iq_watched[k]) begin
    channel = iq_watched[k];
    wait_samples(channel, sample_at(u_channelizer.carriers[channel], frame, position));
  end
endtask

// Residual image of the first read of a frame, failing where there is none
function automatic real iq_residual_at(input int channel, input int frame);
  logic [31:0] word;
  if (!iq_word_at(channel, frame, word)) begin
    fail($sformatf("channel %0d: IQ_COEFF was not read in frame %0d", channel, frame));
    return 0.0;
  end
  return iq_residual_db(u_channelizer.carriers[channel], word);
endfunction

// Print the coefficient of every watched channel in a frame
function automatic void iq_report(input int frame);
  logic [31:0] word;
  real w_re;
  real w_im;
  foreach (iq_watched[k]) begin
    if (!iq_word_at(iq_watched[k], frame, word)) continue;
    iq_target(u_channelizer.carriers[iq_watched[k]], w_re, w_im);
    $display(
        "iq: frame %0d channel %0d w (%0d, %0d), target (%0.1f, %0.1f), residual image %0.1f dB",
        frame, iq_watched[k], iq_part_re(word), iq_part_im(word), w_re * IQ_COEFF_SCALE,
        w_im * IQ_COEFF_SCALE, iq_residual_db(u_channelizer.carriers[iq_watched[k]], word));
  end
endfunction

// Run through a span of frames, printing the coefficients every few frames
task automatic iq_run_frames(input int first_frame, input int last_frame, input int every);
  for (int f = first_frame; f < last_frame; f += every) begin
    iq_run_to(f, 1400);
    iq_report(f);
  end
  iq_run_to(last_frame, 1400);
  iq_report(last_frame);
endtask

// Require the residual image of a frame at or below a limit
function automatic real iq_expect_residual(input int channel, input int frame, input real limit,
                                           input string when);
  real residual;
  residual = iq_residual_at(channel, frame);
  if (residual > limit)
    fail($sformatf(
         "channel %0d: residual image %0.1f dB in frame %0d%s, over %0.1f dB",
         channel,
         residual,
         frame,
         when == "" ? "" : {" ", when},
         limit
         ));
  return residual;
endfunction

// Image before correction
function automatic real iq_uncorrected_db(input int channel);
  return iq_residual_db(u_channelizer.carriers[channel], 32'h0);
endfunction

// Require a nonzero w that has cut the image by a margin
function automatic void iq_expect_adapted(input int channel, input int frame, input string when);
  logic [31:0] word;
  if (!iq_word_at(channel, frame, word)) begin
    fail($sformatf("channel %0d: IQ_COEFF was not read in frame %0d", channel, frame));
    return;
  end
  if (word == 32'h0)
    fail($sformatf("channel %0d: w is zero in frame %0d %s", channel, frame, when));
  else
    void'(iq_expect_residual(channel, frame, iq_uncorrected_db(channel) - IQ_IMPROVEMENT_DB, when));
endfunction

// Commit a new CFG_MODE on a running channel
task automatic iq_commit(input int channel, input logic [31:0] mode);
  logic [31:0] value;
  write_register(channel_address(channel, CFG_MODE_OFFSET), mode);
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  read_register(channel_address(channel, CFG_MODE_OFFSET), value);
  if (value !== mode)
    fail($sformatf("channel %0d: CFG_MODE reads %08x after writing %08x", channel, value, mode));
  $display("iq: channel %0d commits CFG_MODE %08x at sample %0d", channel, mode,
           u_channelizer.accepted[channel]);
endtask

// Silence the pilot block of a frame, widened on each side, so that frame sync misses it. Sample
// n carries time PULSE_SPAN + timing_offset + n (1 + ppm) / 2 in symbols.
function automatic void iq_mute_block(input tb_carrier carrier, input int frame);
  longint first;
  first = symbol_at(carrier, frame, 0) - IQ_MUTE_MARGIN;
  carrier.mute_sample = longint'($floor(2.0 * (real'(first - PULSE_SPAN) - carrier.timing_offset) /
                                        (1.0 + carrier.clock_offset_ppm * 1.0e-6)));
  carrier.mute_length = 2 * (PILOT_LENGTH + 2 * IQ_MUTE_MARGIN);
endfunction

// Write the status registers and IQ_COEFF of the channels once idle, and close the read log
task automatic iq_finish(input int channels[$]);
  int file;
  logic [31:0] word;
  file = $fopen({run_dir, "/registers.log"}, "w");
  if (file == 0) fail($sformatf("cannot write %s/registers.log", run_dir));
  $fdisplay(file, "# registers read once idle: address name channel value");
  foreach (channels[i]) begin
    log_status_registers(file, channels[i]);
    read_coefficient(channels[i], word);
    $fdisplay(file, "%04x IQ_COEFF %0d %08x", iq_coeff_address(channels[i]), channels[i], word);
  end
  $fclose(file);
  $fclose(iq_log);
endtask

function automatic string iq_setting(input tb_carrier carrier);
  return $sformatf("%0.1f dB and %0.1f degrees", carrier.iq_gain_db, carrier.iq_phase_deg);
endfunction

// Announced QPSK at 10 dB, 16-QAM at 17 dB, 64-QAM at 23 dB and 8PSK at 14 dB, with the corrector
// at its reset rate from the first sample. The residual image after the set frames is the
// feature's target, except on 8PSK and on a fifth channel with hierarchical 16-QAM, which
// adapts only under phase lock.
task automatic scenario_iq_converge();
  tb_carrier carrier;
  int constellations[5] = '{CONST_QPSK, CONST_16QAM, CONST_64QAM, CONST_8PSK, CONST_16QAM};
  bit targeted[5] = '{1, 1, 1, 0, 0};
  real levels[5];
  real residuals[5];
  logic [31:0] mode;
  int channels[$];
  int frames;
  string name;
  string summary;
  levels[0] = plusarg_real("esn0_qpsk", 10.0);
  levels[1] = plusarg_real("esn0_16qam", 17.0);
  levels[2] = plusarg_real("esn0_64qam", 23.0);
  levels[3] = plusarg_real("esn0_8psk", 14.0);
  levels[4] = levels[1];
  frames = plusarg_int("frames", 32);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    mode = iq_mode_word(constellations[c], 0, 1, 0, plusarg_int("iq_rate", 0));
    if (c == 4)
      mode = mode_word(CONST_16QAM + 1, 1) | iq_mode_bits(1, 0, plusarg_int("iq_rate", 0));
    start_channel_word(c, mode);
    iq_watch(c);
    channels.push_back(c);
    $display("iq converge: channel %0d %s%s at %0.1f dB, imbalance %s, image %0.1f dB uncorrected",
             c, mode[8] ? "hierarchical " : "", constellation_name(constellations[c]), levels[c],
             iq_setting(carrier), iq_uncorrected_db(c));
  end
  run_source(0);
  iq_run_frames(4, frames, 4);
  check_counts();
  summary = "";
  foreach (constellations[c]) begin
    if (targeted[c]) residuals[c] = iq_expect_residual(c, frames, IQ_RESIDUAL_TARGET_DB, "");
    else residuals[c] = iq_residual_at(c, frames);
    name = {c == 4 ? "hierarchical " : "", constellation_name(constellations[c])};
    summary = {
      summary,
      $sformatf(
          "%s%s %0.0f dB %0.1f dB%s",
          c == 0 ? "" : ", ",
          name,
          levels[c],
          residuals[c],
          targeted[c] ? "" : " (no target)"
      )
    };
    check_blind_lock(c);
  end
  $display("iq converge: residual image after %0d frames at %s: %s, target %0.1f dB", frames,
           iq_setting(u_channelizer.carriers[0]), summary, IQ_RESIDUAL_TARGET_DB);
  iq_finish(channels);
endtask

// Frames of one channel from a transmitted frame on, and those the classifier called right.
// A checked frame that matches no transmitted frame counts as called wrong, placed by the symbol
// shift of the matched ones.
function automatic void iq_identified(input int channel, input longint first, output int right,
                                      output int total);
  tb_carrier carrier;
  carrier = u_channelizer.carriers[channel];
  right   = 0;
  total   = 0;
  foreach (matched_frames[channel][i]) begin
    if (matched_frames[channel][i] < first) continue;
    total++;
    if (matched_reported[channel][i] == matched_constellations[channel][i]) right++;
  end
  if (!symbol_shift_known[channel]) return;
  foreach (unmatched_starts[channel][u]) begin
    if (carrier.frame_number(unmatched_starts[channel][u] + symbol_shift[channel]) >= first)
      total++;
  end
endfunction

// Blind channels cycling the four constellations at their operating Es/N0, each channel starting
// at another one, with the corrector adapting on the class constellation
task automatic scenario_iq_blind();
  tb_carrier carrier;
  int count;
  int frames;
  int first;
  int right;
  int total;
  int channel_right;
  int channel_total;
  int channels[$];
  real rate;
  real esn0_offset;
  count = plusarg_int("channels", 4);
  esn0_offset = plusarg_real("esn0_offset", 0.0);
  frames = plusarg_int("frames", 32);
  first = plusarg_int("first_frame", 12);
  iq_begin();
  for (int c = 0; c < count; c++) begin
    carrier = iq_carrier(c, c % 4, 0.0);
    for (int k = 1; k < 4; k++) carrier.constellation_sequence.push_back((c + k) % 4);
    for (int k = 0; k < 4; k++)
    carrier.esn0_sequence.push_back(BLIND_OPERATING_ESN0[(c+k)%4] + esn0_offset);
    start_channel_word(c, iq_mode_word(0, 1, 1, 0, plusarg_int("iq_rate", 0)));
    skip_frames[c]  = plusarg_int("skip", 1);
    frame_report[c] = 1;
    iq_watch(c);
    channels.push_back(c);
  end
  $display(
      "iq blind: %0d blind channels cycling QPSK, 8PSK, 16-QAM and 64-QAM at %0.1f, %0.1f, %0.1f and %0.1f dB, imbalance %s",
      count, BLIND_OPERATING_ESN0[0], BLIND_OPERATING_ESN0[1], BLIND_OPERATING_ESN0[2],
      BLIND_OPERATING_ESN0[3], iq_setting(u_channelizer.carriers[0]));
  run_source(0);
  iq_run_frames(4, frames, 4);
  check_counts();
  right = 0;
  total = 0;
  for (int c = 0; c < count; c++) begin
    void'(iq_expect_residual(c, frames, IQ_RESIDUAL_TARGET_DB, "on a blind channel"));
    check_blind_frames(c, first, 0, count * 100, plusarg_real("ser", 2.0e-2));
    check_blind_lock(c);
    iq_identified(c, first, channel_right, channel_total);
    right += channel_right;
    total += channel_total;
  end
  void'(report_confusion());
  rate = total == 0 ? 0.0 : real'(right) / real'(total);
  $display("iq blind: %0d of %0d frames from frame %0d identified, %0.2f %%", right, total, first,
           100.0 * rate);
  if (total < count * (frames - first - 1))
    fail($sformatf(
         "%0d frames checked from frame %0d, %0d expected",
         total,
         first,
         count * (frames - first - 1)
         ));
  if (rate < plusarg_real("rate_limit", 0.964))
    fail($sformatf(
         "%0.2f %% of the frames from frame %0d identified, under the %0.2f %% of the classifier study",
         100.0 * rate,
         first,
         100.0 * plusarg_real(
             "rate_limit", 0.964
         )
         ));
  iq_finish(channels);
endtask

// A slip between pilot blocks with w converged: the block that resolves the slip must keep w. On
// the last channel the block after the slip is silenced, so the slip is resolved one block later.
task automatic scenario_iq_slip();
  tb_carrier carrier;
  int constellations[4] = '{CONST_QPSK, CONST_8PSK, CONST_16QAM, CONST_QPSK};
  real levels[4];
  logic [31:0] lock_count;
  int slip_frame;
  int last_frame;
  int channels[$];
  levels[0]  = plusarg_real("esn0_qpsk", 15.0);
  levels[1]  = plusarg_real("esn0_8psk", 18.0);
  levels[2]  = plusarg_real("esn0_16qam", 20.0);
  levels[3]  = levels[0];
  slip_frame = plusarg_int("slip_frame", 16);
  last_frame = slip_frame + plusarg_int("frames_after", 6);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    carrier.slip_angle = constellations[c] == CONST_8PSK ? PI / 4.0 : PI / 2.0;
    carrier.slip_symbols.push_back(symbol_at(carrier, slip_frame, 900));
    start_channel_word(c, iq_mode_word(constellations[c], 0, 1, 0, 0));
    iq_watch(c);
    channels.push_back(c);
    if (c == 3) begin
      iq_mute_block(carrier, slip_frame + 1);
      iq_expect_keep(c, slip_frame + 1, COVER_IQ_MISSED_BLOCK);
      iq_expect_keep(c, slip_frame + 2, COVER_IQ_STEP);
    end else begin
      iq_expect_keep(c, slip_frame + 1, COVER_IQ_STEP);
    end
    $display(
        "iq slip: channel %0d %s at %0.1f dB turned %0.0f degrees at position 900 of frame %0d%s",
        c, constellation_name(constellations[c]), levels[c], carrier.slip_angle * 180.0 / PI,
        slip_frame, c == 3 ? ", the next pilot block silenced" : "");
  end
  run_source(0);
  iq_run_frames(4, slip_frame - 1, 4);
  iq_run_to(slip_frame, 700);
  foreach (constellations[c])
    void'(iq_expect_residual(c, slip_frame, IQ_RESIDUAL_TARGET_DB, "before the slip"));
  iq_run_frames(slip_frame, last_frame, 1);
  check_counts();

  // Expect the forced slip of one unit and no other over the whole run, and w still converged
  foreach (constellations[c]) begin
    read_register(channel_address(c, LOCK_COUNT_OFFSET), lock_count);
    $display("iq slip: channel %0d %0d slip reports of %0d units, LOCK_COUNT %08x", c,
             slip_reports[c], slip_steps[c], lock_count);
    if (slip_reports[c] != 1 || slip_steps[c] != 1 || lock_count !== 32'd1)
      fail($sformatf(
           "channel %0d: %0d slip reports of %0d units and LOCK_COUNT %08x for one slip of one unit",
           c,
           slip_reports[c],
           slip_steps[c],
           lock_count
           ));
    if (frame_lock_drops[c] != 0)
      fail($sformatf("channel %0d lost frame lock %0d times", c, frame_lock_drops[c]));
    void'(iq_expect_residual(c, last_frame, IQ_RESIDUAL_TARGET_DB, "after the slip"));
  end
  iq_finish(channels);
endtask

// A payload of noise on blind channels whose corrector has converged. The frame is held, so its
// sums must be dropped.
task automatic scenario_iq_held();
  tb_carrier carrier;
  int constellations[2] = '{CONST_64QAM, CONST_16QAM};
  real levels[2];
  logic [31:0] events;
  int low_frame;
  int last_frame;
  int channels[$];
  levels[0]  = plusarg_real("esn0_64qam", 26.0);
  levels[1]  = plusarg_real("esn0_16qam", 25.0);
  low_frame  = plusarg_int("low_frame", 14);
  last_frame = low_frame + plusarg_int("frames_after", 4);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    queue_frames(carrier, constellations[c], low_frame - 1);
    queue_frames(carrier, CONST_QPSK, 1);
    queue_frames(carrier, constellations[c], last_frame + 20 - low_frame);
    carrier.payload_esn0_frame = longint'(low_frame);
    carrier.payload_esn0_db = plusarg_real("low_esn0", -5.0);
    start_channel_word(c, iq_mode_word(0, 1, 1, 0, 0));
    skip_frames[c]  = 1;
    frame_report[c] = 1;
    iq_watch(c);
    iq_expect_keep(c, low_frame + 1, COVER_IQ_HELD_FRAME);
    channels.push_back(c);
    $display(
        "iq held: blind channel %0d sends %s at %0.1f dB, the payload of frame %0d QPSK at %0.1f dB",
        c, constellation_name(constellations[c]), levels[c], low_frame, carrier.payload_esn0_db);
  end
  run_source(0);

  // Clear the events before the low frame, then expect it ambiguous, which holds it
  iq_run_frames(4, low_frame - 2, 4);
  iq_run_to(low_frame - 1, 700);
  foreach (constellations[c]) begin
    void'(iq_expect_residual(c, low_frame - 1, IQ_RESIDUAL_TARGET_DB, "before the noise"));
    take_events(c, events);
  end
  iq_run_to(low_frame, 700);
  foreach (constellations[c]) begin
    take_events(c, events);
    $display("iq held: channel %0d EVENT %08x in the low frame", c, events);
    if ((events & EVENT_AMBIGUITY) == 0)
      fail($sformatf("channel %0d: no ambiguity event in the low frame, so it is not held", c));
  end
  iq_run_frames(low_frame, last_frame, 1);
  check_counts();
  foreach (constellations[c]) begin
    void'(iq_expect_residual(c, last_frame, IQ_RESIDUAL_TARGET_DB, "after the noise"));
    check_blind_lock(c);
  end
  iq_finish(channels);
endtask

// Loops held over two pilot blocks while the carrier is turned 45 degrees, in whose frame the
// target of w is turned by 90 degrees. Every update from the hold to the first frame after it
// must keep w.
task automatic scenario_iq_loop_hold();
  tb_carrier carrier;
  int constellations[2] = '{CONST_QPSK, CONST_16QAM};
  real levels[2];
  int hold_frame;
  int held;
  int last_frame;
  int channels[$];
  levels[0]  = plusarg_real("esn0_qpsk", 20.0);
  levels[1]  = plusarg_real("esn0_16qam", 25.0);
  hold_frame = plusarg_int("hold_frame", 14);
  held       = plusarg_int("held_blocks", 2);
  last_frame = hold_frame + held + plusarg_int("frames_after", 3);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    carrier.freq_offset = 0.0;
    carrier.phase_noise_variance = 0.0;
    carrier.clock_offset_ppm = 0.0;

    // Turn by 45 degrees and back, the second time by seven more turns of 45 degrees at one symbol
    carrier.slip_angle = PI / 4.0;
    carrier.slip_symbols.push_back(symbol_at(carrier, hold_frame, 300));
    for (int k = 0; k < 7; k++)
    carrier.slip_symbols.push_back(symbol_at(carrier, hold_frame + held, 300));
    start_channel_word(c, iq_mode_word(constellations[c], 0, 1, 0, 0));
    iq_watch(c);
    for (int f = hold_frame + 1; f <= hold_frame + held + 1; f++)
    iq_expect_keep(c, f, COVER_IQ_LOOP_HOLD);
    channels.push_back(c);
    $display(
        "iq loop hold: channel %0d %s at %0.1f dB, loops held from frame %0d for %0d pilot blocks, carrier turned 45 degrees",
        c, constellation_name(constellations[c]), levels[c], hold_frame, held);
  end
  run_source(0);
  iq_run_frames(4, hold_frame - 1, 4);
  foreach (constellations[c])
    void'(iq_expect_residual(c, hold_frame - 1, IQ_RESIDUAL_TARGET_DB, "before the hold"));
  iq_run_to(hold_frame, 200);
  foreach (constellations[c])
    write_register(channel_address(c, CTRL_OFFSET), CTRL_ENABLE | CTRL_LOOP_HOLD);
  iq_run_to(hold_frame + held, 800);
  foreach (constellations[c]) write_register(channel_address(c, CTRL_OFFSET), CTRL_ENABLE);
  iq_run_frames(hold_frame + held, last_frame, 1);
  check_counts();
  iq_finish(channels);
endtask

// The corrector off for several frames under imbalance, then turned on by a commit. A disabled
// pass writes w = 0, and the first frame after the commit drops the sums of the disabled frame.
task automatic scenario_iq_enable();
  tb_carrier carrier;
  int constellations[3] = '{CONST_QPSK, CONST_16QAM, CONST_64QAM};
  real levels[3];
  int enable_frame;
  int last_frame;
  int channels[$];
  levels[0] = plusarg_real("esn0_qpsk", 15.0);
  levels[1] = plusarg_real("esn0_16qam", 20.0);
  levels[2] = plusarg_real("esn0_64qam", 26.0);
  enable_frame = plusarg_int("enable_frame", 8);
  last_frame = enable_frame + plusarg_int("frames", 16);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    start_channel_word(c, iq_mode_word(constellations[c], 0, 0, 0, 0));
    iq_watch(c);
    for (int f = 0; f <= enable_frame; f++) iq_expect_zero(c, f, COVER_IQ_DISABLED);
    channels.push_back(c);
  end
  $display("iq enable: corrector off until frame %0d, imbalance %s", enable_frame, iq_setting(
           u_channelizer.carriers[0]));
  run_source(0);
  iq_run_frames(4, enable_frame - 2, 4);
  iq_run_to(enable_frame - 1, 700);
  foreach (constellations[c])
    iq_commit(c, iq_mode_word(constellations[c], 0, 1, 0, plusarg_int("iq_rate", 0)));
  iq_run_frames(enable_frame, last_frame, 4);
  check_counts();
  foreach (constellations[c]) begin
    void'(iq_expect_residual(c, last_frame, IQ_RESIDUAL_TARGET_DB, "after the enable"));
    check_blind_lock(c);
  end
  iq_finish(channels);
endtask

// CTRL.RESTART in mid payload with w converged: the channel's first symbols after the restart
// must read w = 0, and the corrector must adapt again
task automatic scenario_iq_restart();
  tb_carrier carrier;
  int constellations[2] = '{CONST_QPSK, CONST_16QAM};
  real levels[2];
  logic [31:0] word;
  int restart_frame;
  int last_frame;
  int channels[$];
  levels[0] = plusarg_real("esn0_qpsk", 15.0);
  levels[1] = plusarg_real("esn0_16qam", 20.0);
  restart_frame = plusarg_int("restart_frame", 16);
  last_frame = restart_frame + plusarg_int("frames_after", 16);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    start_channel_word(c, iq_mode_word(constellations[c], 0, 1, 0, 0));
    iq_watch(c);
    iq_expect_zero(c, restart_frame + 1, COVER_IQ_NO_FRAME_LOCK);
    channels.push_back(c);
  end
  run_source(0);
  iq_run_frames(4, restart_frame, 4);
  foreach (constellations[c]) begin
    void'(iq_expect_residual(c, restart_frame, IQ_RESIDUAL_TARGET_DB, "before the restart"));
  end
  foreach (constellations[c]) begin
    restart_channel(c);
    iq_break(c);
    $display("iq restart: channel %0d restarted at sample %0d", c, u_channelizer.accepted[c]);
  end
  foreach (constellations[c]) begin
    wait_samples(c, u_channelizer.accepted[c] + 2 * IQ_RESTART_SYMBOLS);
    read_coefficient(c, word);
    $display("iq restart: channel %0d IQ_COEFF %08x after %0d symbols", c, word,
             IQ_RESTART_SYMBOLS);
    if (word != 32'h0)
      fail($sformatf("channel %0d: IQ_COEFF reads %08x after the restart's first symbols", c, word
           ));
  end
  iq_run_frames(restart_frame + 4, last_frame, 4);
  check_counts();
  foreach (constellations[c])
    void'(iq_expect_residual(c, last_frame, IQ_RESIDUAL_TARGET_DB, "after the restart"));
  iq_finish(channels);
endtask

// Commits of IQ_ENABLE, IQ_HOLD and IQ_RATE applied at frame starts. The model places every
// apply, and the testbench checks what the rule fixes by itself.
localparam int IQ_COMMIT_STEPS = 10;

function automatic longint iq_action_place(input int frame, input int position);
  return longint'(frame) * FRAME_LENGTH + longint'(position);
endfunction

localparam int IQ_EDGE_POSITIONS[IQ_COMMIT_STEPS] = '{1462, 1466, 1470, 1474, 0, 4, 8, 30, 34, 38};

task automatic scenario_iq_commits();
  tb_carrier carrier;
  int constellations[4] = '{CONST_QPSK, CONST_16QAM, CONST_64QAM, CONST_QPSK};
  real levels[4];
  int action_frames[$];
  int action_positions[$];
  int action_channels[$];
  logic [31:0] action_modes[$];
  int order[$];
  int first;
  int rate_frame;
  int hold_frame;
  int release_frame;
  int off_frame;
  int on_frame;
  int last_frame;
  logic [31:0] word;
  int channels[$];
  levels[0] = plusarg_real("esn0_qpsk", 15.0);
  levels[1] = plusarg_real("esn0_16qam", 20.0);
  levels[2] = plusarg_real("esn0_64qam", 26.0);
  levels[3] = levels[0];
  rate_frame = plusarg_int("rate_frame", 6);
  hold_frame = plusarg_int("hold_frame", 8);
  release_frame = hold_frame + 4;
  off_frame = plusarg_int("off_frame", 8);
  on_frame = off_frame + 3;
  last_frame = plusarg_int("last_frame", 18);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    start_channel_word(c, iq_mode_word(constellations[c], 0, 1, 0, 0));
    iq_watch(c);
    channels.push_back(c);
  end

  // Channel 0 steps through the four rates, three frames each
  for (int k = 1; k <= 4; k++) begin
    action_frames.push_back(rate_frame + 3 * (k - 1) - 1);
    action_positions.push_back(700);
    action_channels.push_back(0);
    action_modes.push_back(iq_mode_word(constellations[0], 0, 1, 0, k % 4));
  end

  // Channel 1 holds w over four frames, so the frame after the release drops its sums too
  action_frames.push_back(hold_frame - 1);
  action_positions.push_back(700);
  action_channels.push_back(1);
  action_modes.push_back(iq_mode_word(constellations[1], 0, 1, 1, 0));
  action_frames.push_back(release_frame - 1);
  action_positions.push_back(700);
  action_channels.push_back(1);
  action_modes.push_back(iq_mode_word(constellations[1], 0, 1, 0, 0));
  for (int f = hold_frame; f <= release_frame; f++) iq_expect_keep(1, f, COVER_IQ_HOLD);

  // Channel 2 turns the corrector off for three frames, then on from zero
  action_frames.push_back(off_frame - 1);
  action_positions.push_back(700);
  action_channels.push_back(2);
  action_modes.push_back(iq_mode_word(constellations[2], 0, 0, 0, 0));
  action_frames.push_back(on_frame - 1);
  action_positions.push_back(700);
  action_channels.push_back(2);
  action_modes.push_back(iq_mode_word(constellations[2], 0, 1, 0, 0));
  for (int f = off_frame; f <= on_frame; f++) iq_expect_zero(2, f, COVER_IQ_DISABLED);

  // Channel 3 commits every field close to frame starts, one commit a frame
  for (int k = 0; k < IQ_COMMIT_STEPS; k++) begin
    action_frames.push_back(rate_frame + k - (IQ_EDGE_POSITIONS[k] > 700 ? 1 : 0));
    action_positions.push_back(IQ_EDGE_POSITIONS[k]);
    action_channels.push_back(3);
    action_modes.push_back(iq_mode_word(constellations[3], 0, k % 5 != 3, k % 3 == 1, k % 4));
  end

  // Order the commits by their place in the aligned frames
  foreach (action_frames[i]) begin
    int place;
    place = order.size();
    while (place > 0 && iq_action_place(
        action_frames[order[place-1]], action_positions[order[place-1]]
    ) > iq_action_place(
        action_frames[i], action_positions[i]
    ))
    place--;
    order.insert(place, i);
  end
  $display(
      "iq commits: %0d commits, rates on channel 0 from frame %0d, hold on channel 1 in frames %0d to %0d, corrector off on channel 2 in frames %0d to %0d",
      order.size(), rate_frame, hold_frame, release_frame - 1, off_frame, on_frame - 1);
  run_source(0);
  foreach (order[k]) begin
    first = order[k];
    iq_run_to(action_frames[first], action_positions[first]);
    if (action_channels[first] == 2 && action_frames[first] == off_frame - 1) begin
      if (!iq_word_at(2, off_frame - 1, word) || word == 32'h0)
        fail("channel 2: w is zero before the corrector is turned off");
    end
    iq_commit(action_channels[first], action_modes[first]);
  end
  iq_run_frames(4, last_frame, 4);
  check_counts();
  foreach (constellations[c]) check_blind_lock(c);
  iq_finish(channels);
endtask

// Whether a word has its part past the range at the limit, 0 marking a part within the range
function automatic bit iq_at_limit(input logic [31:0] word, input int limit_re, input int limit_im);
  if (limit_re != 0 && iq_part_re(word) != limit_re) return 0;
  if (limit_im != 0 && iq_part_im(word) != limit_im) return 0;
  return 1;
endfunction

function automatic string iq_text(input logic [31:0] word);
  return $sformatf("(%0d, %0d)", iq_part_re(word), iq_part_im(word));
endfunction

// Imbalances beyond the range of w, one part of the target past 0.25 on each channel in one
// direction, with the clamp event masked in. An increment moves a part by at most 127, so no
// part can reach a limit before 32 applied updates.
task automatic scenario_iq_clamp();
  tb_carrier carrier;
  real gain_db;
  real phase_deg;
  real gains[4];
  real phases[4];
  real target_re;
  real target_im;
  logic [31:0] word;
  logic [31:0] value;
  int expected_re[4];
  int expected_im[4];
  int quiet_frame;
  int last_frame;
  int channels[$];
  gain_db = plusarg_real("clamp_gain_db", 5.0);
  phase_deg = plusarg_real("clamp_phase_deg", 30.0);
  gains = '{gain_db, -gain_db, 0.0, 0.0};
  phases = '{0.0, 0.0, phase_deg, -phase_deg};
  quiet_frame = plusarg_int("quiet_frame", 20);
  last_frame = plusarg_int("frames", 42);
  iq_begin();
  foreach (gains[c]) begin
    carrier = iq_carrier(c, CONST_QPSK, esn0_db);
    carrier.iq_gain_db = gains[c];
    carrier.iq_phase_deg = phases[c];
    iq_target(carrier, target_re, target_im);
    expected_re[c] = target_re > IQ_COEFF_RANGE ? IQ_COEFF_MAX : target_re < -IQ_COEFF_RANGE ?
        IQ_COEFF_MIN : 0;
    expected_im[c] = target_im > IQ_COEFF_RANGE ? IQ_COEFF_MAX : target_im < -IQ_COEFF_RANGE ?
        IQ_COEFF_MIN : 0;
    if (expected_re[c] == 0 && expected_im[c] == 0)
      fail($sformatf("channel %0d: the target (%0.4f, %0.4f) lies in range", c, target_re, target_im
           ));
    write_register(channel_address(c, EVENT_MASK_OFFSET), EVENT_IQ_CLAMP);
    read_register(channel_address(c, EVENT_MASK_OFFSET), value);
    if (value !== EVENT_IQ_CLAMP)
      fail($sformatf(
           "channel %0d: EVENT_MASK reads %08x after writing %08x", c, value, EVENT_IQ_CLAMP));
    start_channel_word(c, iq_mode_word(CONST_QPSK, 0, 1, 0, 0));
    iq_watch(c);
    channels.push_back(c);
    $display("iq clamp: channel %0d QPSK at %0.1f dB, imbalance %s, target w (%0.4f, %0.4f)", c,
             esn0_db, iq_setting(carrier), target_re, target_im);
  end
  write_register(IRQ_ENABLE_ADDRESS, 32'h1);
  run_source(0);

  // No clamp before 32 updates
  iq_run_frames(4, quiet_frame, 4);
  foreach (gains[c]) begin
    read_register(channel_address(c, EVENT_OFFSET), value);
    if ((value & EVENT_IQ_CLAMP) != 0)
      fail($sformatf("channel %0d: EVENT %08x shows a clamp in frame %0d", c, value, quiet_frame));
  end
  read_register(IRQ_STATUS_ADDRESS, value);
  if (value !== 32'h0 || dmd_host_irq !== 1'b0)
    fail($sformatf("IRQ_STATUS %08x and interrupt %0d before any clamp", value, dmd_host_irq));

  // Expect the part at its limit once it gets there, and the event and interrupt at the end
  iq_run_frames(quiet_frame + 4, last_frame, 4);
  check_counts();
  foreach (gains[c]) begin
    bit reached;
    reached = 0;
    foreach (iq_frames[c][i]) begin
      word = iq_words[c][i];
      if (iq_at_limit(word, expected_re[c], expected_im[c])) begin
        if (!reached)
          $display(
              "iq clamp: channel %0d reaches w %s in frame %0d", c, iq_text(word), iq_frames[c][i]
          );
        reached = 1;
      end else if (reached) begin
        fail($sformatf(
             "channel %0d: w %s in frame %0d left its limit", c, iq_text(word), iq_frames[c][i]));
      end
    end
    read_coefficient(c, word);
    if (!iq_at_limit(word, expected_re[c], expected_im[c]))
      fail($sformatf(
           "channel %0d: w %s at the end, the part past the range must read %0d",
           c,
           iq_text(
               word
           ),
           expected_re[c] != 0 ? expected_re[c] : expected_im[c]
           ));
    read_register(channel_address(c, EVENT_OFFSET), value);
    $display("iq clamp: channel %0d w %s, EVENT %08x", c, iq_text(word), value);
    if ((value & EVENT_IQ_CLAMP) == 0)
      fail($sformatf("channel %0d: EVENT %08x has no clamp event", c, value));
  end
  read_register(IRQ_STATUS_ADDRESS, value);
  if (value !== 32'h1) fail($sformatf("IRQ_STATUS reads %08x with masked-in clamp events", value));
  read_register(IRQ_CHANNEL_LO_ADDRESS, value);
  if (value !== 32'hF)
    fail($sformatf("IRQ_CHANNEL_LO reads %08x, channels 0 to 3 have a clamp event", value));
  if (dmd_host_irq !== 1'b1) fail("interrupt is low with masked-in clamp events");

  // Write IQ_COEFF, which is read-only, and expect OKAY and no change
  read_coefficient(0, word);
  write_register(iq_coeff_address(0), 32'h0);
  read_coefficient(0, value);
  if (value !== word)
    fail($sformatf("channel 0: IQ_COEFF reads %08x after a write, %08x before it", value, word));

  // Clear the clamp events, which drops the interrupt
  foreach (gains[c]) write_register(channel_address(c, EVENT_OFFSET), EVENT_IQ_CLAMP);
  wait_cycles(4);
  if (dmd_host_irq !== 1'b0) fail("interrupt is still high after the clamp events were cleared");
  read_register(IRQ_STATUS_ADDRESS, value);
  if (value !== 32'h0)
    fail($sformatf("IRQ_STATUS reads %08x after the clamp events were cleared", value));
  iq_finish(channels);
endtask

// Channel 9 adapting alone or among 63 channels that adapt and are reconfigured, their corrector
// fields included
task automatic scenario_iq_isolation();
  tb_carrier carrier;
  int channel;
  int shared;
  longint samples;
  logic [31:0] word;
  real residual;
  int channels[$];
  channel = 9;
  shared  = plusarg_int("shared", 0);
  samples = longint'(plusarg_int("samples", 12 * 2 * FRAME_LENGTH));
  iq_begin();
  carrier = make_carrier(channel, plusarg_real("rate", 100.0), CONST_16QAM);
  u_channelizer.schedule.limit(channel, samples);
  start_channel_word(channel, iq_mode_word(CONST_16QAM, 0, 1, 0, 0));
  if (shared != 0) begin
    background_iq = 1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c == channel) continue;
      carrier = make_carrier(c, fill_rate(100.0, NUM_CHANNELS - 1), c % 4);
      start_channel_word(c, iq_mode_word(c % 4, 0, 1, 0, c % 4));
    end
  end
  u_channelizer.running = 1;
  if (shared != 0) begin
    fork
      reconfigure_others(channel);
    join_none
  end

  // Commit a new rate mid-frame, at the same sample in both runs
  wait_samples(channel, 2 * symbol_at(u_channelizer.carriers[channel], 3, 700));
  write_register(channel_address(channel, CFG_MODE_OFFSET), iq_mode_word(CONST_16QAM, 0, 1, 0, 1));
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  wait_samples(channel, samples);
  background_stop = 1;
  $display("iq isolation: channel %0d took %0d samples, %0d reconfigurations of other channels",
           channel, u_channelizer.accepted[channel], background_actions);
  wait_cycles(1000);
  check_counts();

  // Expect the channel to have adapted, so the comparison covers the corrector's state
  read_coefficient(channel, word);
  $display("iq isolation: channel %0d w (%0d, %0d), residual image %0.1f dB, %0.1f dB uncorrected",
           channel, iq_part_re(word), iq_part_im(word), iq_residual_db(
           u_channelizer.carriers[channel], word), iq_uncorrected_db(channel));
  residual = iq_residual_db(u_channelizer.carriers[channel], word);
  if (word == 32'h0)
    fail($sformatf("channel %0d: w is zero, the corrector did not adapt", channel));
  else if (residual > iq_uncorrected_db(channel) - IQ_IMPROVEMENT_DB)
    fail(
        $sformatf(
        "channel %0d: the corrector cut the image by less than %0.1f dB", channel, IQ_IMPROVEMENT_DB
        ));
  channels.push_back(channel);
  iq_finish(channels);
endtask

// Reset in mid-traffic while the corrector adapts, then a read of IQ_COEFF, a CFG_MODE write and a
// sample offered from the first cycle after the internal reset
task automatic scenario_iq_reset();
  tb_carrier carrier;
  logic [31:0] written;
  logic [31:0] word;
  logic [31:0] readback;
  logic [1:0] write_response;
  logic [1:0] read_response;
  int reset_frame;
  int last_frame;
  int channels[$];
  reset_frame = plusarg_int("reset_frame", 8);
  last_frame  = reset_frame + plusarg_int("frames_after", 8);
  iq_begin();
  for (int c = 0; c < 4; c++) begin
    carrier = iq_carrier(c, c, esn0_db);
    start_channel_word(c, iq_mode_word(c, 0, 1, 0, 0));
    iq_watch(c);
    channels.push_back(c);
  end
  run_source(0);
  iq_run_frames(4, reset_frame - 1, 4);
  iq_run_to(reset_frame, 900);
  for (int c = 0; c < 4; c++) iq_expect_adapted(c, reset_frame, "before the reset");

  // Reset with samples and beats moving, after the source's pending sample is taken
  discards_expected = 1;
  u_host.configure(seed, 0);
  hold_source();
  apply_reset(plusarg_int("reset_length", 13));
  for (int c = 0; c < 4; c++) iq_break(c);
  written = iq_mode_word(CONST_QPSK, 0, 1, 0, 2);
  wait_sweep_cycle(-1);
  @(negedge clk);
  u_channelizer.schedule.due[0] = real'(u_channelizer.schedule.slot);
  u_channelizer.running = 1;
  @(posedge clk);
  fork
    watch_ports(200);
    u_host.write(channel_address(0, CFG_MODE_OFFSET), written, write_response);
    u_host.read(iq_coeff_address(1), word, read_response);
  join
  check_first_handshakes("IQ_COEFF read after a reset in traffic", 0, SWEEP_HOST_OPEN,
                         SWEEP_SAMPLE_OPEN);
  $display("iq reset: first write answered %0d, first IQ_COEFF read gave %08x answered %0d",
           write_response, word, read_response);
  if (write_response !== 2'b00 || read_response !== 2'b00 || word !== 32'h0)
    fail($sformatf(
         "first write answered %0d, first IQ_COEFF read gave %08x answered %0d, zero expected",
         write_response,
         word,
         read_response
         ));
  read_register(channel_address(0, CFG_MODE_OFFSET), readback);
  if (readback !== written)
    fail($sformatf("CFG_MODE of channel 0 reads %08x after writing %08x", readback, written));

  // Bring the channels back and expect them to adapt from zero
  for (int c = 0; c < 4; c++) start_channel_word(c, iq_mode_word(c, 0, 1, 0, 0));
  iq_run_frames(reset_frame + 4, last_frame, 4);
  check_counts();
  for (int c = 0; c < 4; c++) iq_expect_adapted(c, last_frame, "after the reset");
  iq_finish(channels);
endtask

localparam logic [31:0] EVENT_FRAME_LOCK = 32'h01;
localparam logic [31:0] EVENT_PHASE_LOST = 32'h04;

// Carrier without frequency offset, phase noise or clock offset
function automatic void iq_quiet_carrier(input tb_carrier carrier);
  carrier.freq_offset = 0.0;
  carrier.phase_noise_variance = 0.0;
  carrier.clock_offset_ppm = 0.0;
endfunction

// Slips in LOCK_COUNT and false-lock corrections in CORRECTION_COUNT of a channel
task automatic iq_step_counts(input int channel, output int slips, output int corrections);
  logic [31:0] value;
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), value);
  slips = int'(value[15:0]);
  read_register(correction_address(channel), value);
  corrections = int'(value);
endtask

// Expect no pilot step since earlier counts, and no loss of frame lock
task automatic iq_expect_no_step(input int channel, input int slips_before,
                                 input int corrections_before, input int frame);
  int slips;
  int corrections;
  iq_step_counts(channel, slips, corrections);
  $display("iq: channel %0d %0d slips and %0d corrections counted, %0d and %0d in frame %0d",
           channel, slips, corrections, slips_before, corrections_before, frame);
  if (slips != slips_before || corrections != corrections_before)
    fail($sformatf(
         "channel %0d: a pilot step since frame %0d (%0d slips, %0d corrections, %0d and %0d before)",
         channel,
         frame,
         slips,
         corrections,
         slips_before,
         corrections_before
         ));
  if (frame_lock_drops[channel] != 0)
    fail($sformatf("channel %0d lost frame lock %0d times", channel, frame_lock_drops[channel]));
endtask

// Hierarchical 16-QAM and nested 64-QAM in pairs. The second channel of a pair gets a burst of
// noise at the start of one payload, which takes its phase lock until later in that payload. The
// sums of that frame must be dropped, while the first channel of the pair adapts at the same
// pilot block. A whole payload of noise lets the loop wander off the pilots' frame, so the burst
// is kept short.
task automatic scenario_iq_phase_lock();
  tb_carrier carrier;
  int constellations[4] = '{CONST_16QAM, CONST_16QAM, CONST_64QAM, CONST_64QAM};
  real levels[4];
  logic [31:0] events;
  int slips_before[4];
  int corrections_before[4];
  int low_frame;
  int last_frame;
  int channels[$];
  levels[0]  = plusarg_real("esn0_16qam", 25.0);
  levels[1]  = levels[0];
  levels[2]  = plusarg_real("esn0_64qam", 30.0);
  levels[3]  = levels[2];
  low_frame  = plusarg_int("low_frame", 7);
  last_frame = low_frame + 3;
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    iq_quiet_carrier(carrier);
    iq_expect_move(c, low_frame, COVER_IQ_APPLIED);
    if (c % 2 == 1) begin
      carrier.payload_esn0_frame = longint'(low_frame);
      carrier.payload_esn0_db = plusarg_real("low_esn0", 0.0);
      carrier.payload_esn0_span = plusarg_int("low_span", 400);
      iq_expect_keep(c, low_frame + 1, COVER_IQ_NO_PHASE_LOCK);
    end else begin
      iq_expect_move(c, low_frame + 1, COVER_IQ_APPLIED);
    end
    iq_expect_move(c, low_frame + 2, COVER_IQ_APPLIED);
    start_channel_word(c, mode_word(constellations[c] + 1, 1) | iq_mode_bits(1, 0, 0));
    iq_watch(c);
    channels.push_back(c);
    $display(
        "iq phase lock: channel %0d %s %s at %0.1f dB, the first %0d payload symbols of frame %0d at %0.1f dB",
        c, constellations[c] == CONST_16QAM ? "hierarchical" : "nested", constellation_name(
        constellations[c]), levels[c], carrier.payload_esn0_span, low_frame,
        carrier.payload_esn0_db);
  end
  run_source(0);
  iq_run_frames(4, low_frame - 1, 4);
  foreach (constellations[c]) begin
    iq_step_counts(c, slips_before[c], corrections_before[c]);
    take_events(c, events);
  end

  // Expect the phase lock lost in the low frame only
  iq_run_frames(low_frame, low_frame, 1);
  foreach (constellations[c]) begin
    take_events(c, events);
    $display("iq phase lock: channel %0d EVENT %08x in frame %0d", c, events, low_frame);
    if (c % 2 == 1 && (events & EVENT_PHASE_LOST) == 0)
      fail($sformatf("channel %0d: no phase lock loss in the low frame %0d", c, low_frame));
    if (c % 2 == 0 && (events & EVENT_PHASE_LOST) != 0)
      fail($sformatf("channel %0d: phase lock lost in frame %0d", c, low_frame));
  end
  iq_run_frames(low_frame + 1, last_frame, 1);
  check_counts();
  foreach (constellations[c])
    iq_expect_no_step(c, slips_before[c], corrections_before[c], low_frame - 1);
  iq_finish(channels);
endtask

// Blind channels with the corrector on from the start. The first classified frame, the one that
// starts with the second pilot block after the block of frame lock, is summed before any winner
// is known, so its sums must be dropped and w must still read zero after the next block. The
// frame after it knows its constellation and moves w.
task automatic scenario_iq_blind_unknown();
  tb_carrier carrier;
  int constellations[2] = '{CONST_QPSK, CONST_16QAM};
  real levels[2];
  logic [31:0] events;
  logic [31:0] corrections;
  int lock_frame;
  int classified;
  int last_frame;
  int channels[$];
  levels[0]  = plusarg_real("esn0_qpsk", 20.0);
  levels[1]  = plusarg_real("esn0_16qam", 25.0);
  lock_frame = plusarg_int("lock_frame", 1);
  classified = lock_frame + 2;
  last_frame = classified + plusarg_int("frames_after", 4);
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    iq_quiet_carrier(carrier);
    start_channel_word(c, iq_mode_word(0, 1, 1, 0, 0));
    skip_frames[c]  = classified - lock_frame;
    frame_report[c] = 1;
    iq_watch(c);
    iq_expect_zero(c, classified + 1, COVER_IQ_CLASS_UNKNOWN);
    iq_expect_move(c, classified + 2, COVER_IQ_APPLIED);
    channels.push_back(c);
    $display(
        "iq blind unknown: blind channel %0d sends %s at %0.1f dB, frame lock expected on the pilot block of frame %0d, first classified frame %0d",
        c, constellation_name(constellations[c]), levels[c], lock_frame, classified);
  end
  run_source(0);

  // Expect frame lock on the first whole pilot block, which places the first classified frame
  iq_run_to(lock_frame, 700);
  foreach (constellations[c]) begin
    take_events(c, events);
    $display("iq blind unknown: channel %0d EVENT %08x in frame %0d", c, events, lock_frame);
    if ((events & EVENT_FRAME_LOCK) == 0)
      fail($sformatf("channel %0d: no frame lock on the pilot block of frame %0d", c, lock_frame));
  end
  iq_run_frames(lock_frame + 1, last_frame, 1);
  check_counts();

  // Expect w zero in every frame up to the apply after the first classified frame
  foreach (constellations[c]) begin
    foreach (iq_frames[c][i]) begin
      if (iq_frames[c][i] <= classified + 1 && iq_words[c][i] != 32'h0)
        fail($sformatf(
             "channel %0d: IQ_COEFF reads %08x in frame %0d, before any sums could be applied",
             c,
             iq_words[c][i],
             iq_frames[c][i]
             ));
    end
    check_blind_frames(c, classified + 1, last_frame - classified - 1, 0, ser_limit);
    check_blind_lock(c);
    read_register(correction_address(c), corrections);
    if (corrections !== 32'h0)
      fail($sformatf(
           "channel %0d: CORRECTION_COUNT reads %08x, no pilot step expected", c, corrections));
  end
  iq_finish(channels);
endtask

// Sample whose strobe gives the receiver the symbol at a transmitted frame position. Sample n
// carries the pulse peak of symbol n / 2 + PULSE_SPAN + timing_offset, and the timing recovery
// strobes the symbol two samples after the last sample before that peak.
function automatic longint iq_pass_sample(input tb_carrier carrier, input int frame,
                                          input int position);
  real peak;
  peak = 2.0 * (real'(symbol_at(carrier, frame, position) - PULSE_SPAN) - carrier.timing_offset);
  return longint'($floor(peak)) + 2;
endfunction

// LOOP_HOLD set after the decision pass at position 32 and before the apply at position 36, and
// cleared in the payload. The increment due at position 36 must be applied under the hold, and
// the held passes spoil the frame, so the next update must keep w.
task automatic scenario_iq_hold_apply();
  tb_carrier carrier;
  int constellations[2] = '{CONST_QPSK, CONST_16QAM};
  real levels[2];
  longint targets[2];
  int order[$];
  int slips_before[2];
  int corrections_before[2];
  int hold_frame;
  int release_position;
  int last_frame;
  string applies;
  int channels[$];
  levels[0] = plusarg_real("esn0_qpsk", 20.0);
  levels[1] = plusarg_real("esn0_16qam", 25.0);
  hold_frame = plusarg_int("hold_frame", 6);
  release_position = plusarg_int("release_position", 120);
  last_frame = hold_frame + plusarg_int("frames_after", 3);
  applies = "";
  iq_begin();
  foreach (constellations[c]) begin
    carrier = iq_carrier(c, constellations[c], levels[c]);
    iq_quiet_carrier(carrier);
    start_channel_word(c, iq_mode_word(constellations[c], 0, 1, 0, 0));
    iq_watch(c);
    iq_expect_move(c, hold_frame, COVER_IQ_APPLIED_LOOP_HOLD);
    iq_expect_keep(c, hold_frame + 1, COVER_IQ_LOOP_HOLD);
    iq_expect_move(c, hold_frame + 2, COVER_IQ_APPLIED);
    channels.push_back(c);
    applies = {applies, c == 0 ? "" : ",", $sformatf("%0d:1", c)};
    targets[c] = iq_pass_sample(carrier, hold_frame, 33) + 1;
    $display(
        "iq hold apply: channel %0d %s at %0.1f dB, LOOP_HOLD from the pass at position 33 of frame %0d (sample %0d) to position %0d",
        c, constellation_name(constellations[c]), levels[c], hold_frame, targets[c] - 1,
        release_position);
  end
  meta_lines.push_back({"hold_applies=", applies});
  run_source(0);
  iq_run_frames(4, hold_frame - 1, 4);
  foreach (constellations[c]) iq_step_counts(c, slips_before[c], corrections_before[c]);

  // Set the hold on each channel once its pass at position 33 has its sample
  foreach (targets[c]) begin
    int place;
    place = order.size();
    while (place > 0 && targets[order[place-1]] > targets[c]) place--;
    order.insert(place, c);
  end
  foreach (order[k]) begin
    wait_samples(order[k], targets[order[k]]);
    write_register(channel_address(order[k], CTRL_OFFSET), CTRL_ENABLE | CTRL_LOOP_HOLD);
    $display("iq hold apply: channel %0d LOOP_HOLD written at sample %0d", order[k],
             u_channelizer.accepted[order[k]]);
  end
  iq_run_to(hold_frame, release_position);
  foreach (constellations[c]) write_register(channel_address(c, CTRL_OFFSET), CTRL_ENABLE);
  iq_run_frames(hold_frame, last_frame, 1);
  check_counts();
  foreach (constellations[c])
    iq_expect_no_step(c, slips_before[c], corrections_before[c], hold_frame - 1);
  iq_finish(channels);
endtask
