// Phase detector functional coverage

// Decision rules of a pass
localparam int COVER_RULE_FULL = 0;
localparam int COVER_RULE_ACQUIRING = 1;
localparam int COVER_RULE_LOCKED = 2;
localparam int COVER_RULE_PILOT = 3;
localparam int COVER_RULE_COAST = 4;
localparam int COVER_RULE_BLIND = 5;

int cover_detector;
int cover_rule;
int cover_decision;
int cover_thresholds;
bit cover_acquired;

covergroup cg_phase_decision;
  cp_detector: coverpoint cover_detector {
    bins e1 = {0}; bins e2 = {1}; bins e3 = {2}; bins e4 = {3}; bins e5 = {4};
  }
  cp_rule: coverpoint cover_rule {
    bins full = {COVER_RULE_FULL};
    bins hierarchical_acquiring = {COVER_RULE_ACQUIRING};
    bins hierarchical_locked = {COVER_RULE_LOCKED};
    bins pilot = {COVER_RULE_PILOT};
    bins coast = {COVER_RULE_COAST};
    bins blind_unclassified = {COVER_RULE_BLIND};
  }
  cp_decision: coverpoint cover_decision {
    bins qpsk = {1}; bins psk8 = {2}; bins qam16 = {3}; bins qam64 = {4};
  }
  x_detector_rule: cross cp_detector, cp_rule;
  x_decision_rule: cross cp_decision, cp_rule;
endgroup

covergroup cg_phase_lock;
  cp_event: coverpoint cover_acquired {bins lost = {0}; bins acquired = {1};}
  cp_thresholds: coverpoint cover_thresholds {
    bins qpsk = {1}; bins psk8 = {2}; bins qam16 = {3}; bins qam64 = {4};
  }
  x_event_thresholds: cross cp_event, cp_thresholds;
endgroup

int cover_pair_real;
int cover_pair_imaginary;

covergroup cg_phase_pair;
  // Named bins: the simulator's coverage gives no data for a bin array
  cp_real: coverpoint cover_pair_real {
    bins minus2 = {-2}; bins minus1 = {-1}; bins zero = {0}; bins plus1 = {1}; bins plus2 = {2};
  }
  cp_imaginary: coverpoint cover_pair_imaginary {
    bins minus2 = {-2}; bins minus1 = {-1}; bins zero = {0}; bins plus1 = {1}; bins plus2 = {2};
  }
endgroup

cg_phase_decision cover_phase_decision = new();
cg_phase_lock cover_phase_lock = new();
cg_phase_pair cover_phase_pair_values = new();

// Sample the rule of a symbol pass and the lock event it gives
function automatic void cover_phase_pass(input rotated_pass_t pass, input frame_flags_t flags,
                                         input bit locked, input bit acquired, input bit lost);
  int code;
  code = decision_code(pass, flags);
  cover_detector = int'(pass.configuration.detector) > 4 ? 2 : int'(pass.configuration.detector);
  cover_decision = code;
  if (flags.frame_lock && flags.pilot) cover_rule = COVER_RULE_PILOT;
  else if (coasts(pass, flags)) cover_rule = COVER_RULE_COAST;
  else if (code == 0) cover_rule = COVER_RULE_BLIND;
  else if (pass.configuration.hierarchical && code >= 3)
    cover_rule = locked ? COVER_RULE_LOCKED : COVER_RULE_ACQUIRING;
  else cover_rule = COVER_RULE_FULL;
  cover_phase_decision.sample();
  if (acquired || lost) begin
    cover_acquired   = acquired;
    cover_thresholds = lock_code(pass, flags);
    cover_phase_lock.sample();
  end
endfunction

// Sample the sign pair of a symbol pass
function automatic void cover_phase_pair(input int real_part, input int imaginary_part);
  cover_pair_real = real_part;
  cover_pair_imaginary = imaginary_part;
  cover_phase_pair_values.sample();
endfunction
