// Classifier functional coverage

localparam int COVER_OUTCOME_FIRST = 0;
localparam int COVER_OUTCOME_KEPT = 1;
localparam int COVER_OUTCOME_CHANGE = 2;
localparam int COVER_OUTCOME_AMBIGUOUS = 3;

int cover_winner;
int cover_outcome;

covergroup cg_class_verdict;
  cp_winner: coverpoint cover_winner {
    bins qpsk = {0}; bins psk8 = {1}; bins qam16 = {2}; bins qam64 = {3}; bins none = {-1};
  }
  cp_outcome: coverpoint cover_outcome {
    bins first_winner = {COVER_OUTCOME_FIRST};
    bins kept = {COVER_OUTCOME_KEPT};
    bins change = {COVER_OUTCOME_CHANGE};
    bins ambiguous = {COVER_OUTCOME_AMBIGUOUS};
  }
  x_winner_outcome: cross cp_winner, cp_outcome{
    ignore_bins winner_ambiguous = binsof (cp_outcome.ambiguous) && !binsof (cp_winner.none);
    ignore_bins none_decided = binsof (cp_winner.none) && !binsof (cp_outcome.ambiguous);
  }
endgroup

cg_class_verdict cover_class_verdict = new();

// Sample the expected verdict of a window
function automatic void cover_verdict(input window_t window);
  cover_winner = window.winner < 0 ? -1 : window.winner;
  cover_outcome = window.ambiguous != 0 ? COVER_OUTCOME_AMBIGUOUS
      : window.change != 0 ? COVER_OUTCOME_CHANGE
      : window.known != 0 ? COVER_OUTCOME_KEPT : COVER_OUTCOME_FIRST;
  cover_class_verdict.sample();
endfunction
