// Register block functional coverage

`include "tb_axil_coverage.svh"

// Saturating counts of the status word
localparam int COVER_COUNT_SLIPS = 0;
localparam int COVER_COUNT_LOSSES = 1;
localparam int COVER_COUNT_CHANGES = 2;
localparam int COVER_COUNT_AMBIGUOUS = 3;
localparam int COVER_COUNT_DISCARDS = 4;
localparam int COVER_COUNT_CORRECTIONS = 5;

// Control writes that meet a command
localparam int COVER_CONTROL_COMMIT_PENDING = 0;
localparam int COVER_CONTROL_RESTART_BUSY = 1;
localparam int COVER_CONTROL_DRAIN_BUSY = 2;
localparam int COVER_CONTROL_RESTART_DONE = 3;
localparam int COVER_CONTROL_DRAIN_DONE = 4;

int cover_collision_kind;
int cover_collision_offset;
int cover_source;
int cover_counter;
int cover_control;
logic [15:0] cover_last_count[COVER_CHANNELS][5];

covergroup cg_regs_collision;
  cp_commit_against_copy: coverpoint cover_collision_offset iff (cover_collision_kind == 0) {
    bins at_minus_3 = {-3};
    bins at_minus_2 = {-2};
    bins at_minus_1 = {-1};
    bins at_zero = {0};
    bins at_plus_1 = {1};
    bins at_plus_2 = {2};
    bins at_plus_3 = {3};
  }
  cp_cfg_write_against_copy: coverpoint cover_collision_offset iff (cover_collision_kind == 1) {
    bins at_minus_3 = {-3};
    bins at_minus_2 = {-2};
    bins at_minus_1 = {-1};
    bins at_zero = {0};
    bins at_plus_1 = {1};
    bins at_plus_2 = {2};
    bins at_plus_3 = {3};
  }
  cp_cfg_read_behind_copies: coverpoint cover_collision_offset iff (cover_collision_kind == 2) {
    bins at_plus_1 = {1};
    bins at_plus_2 = {2};
    bins at_plus_3 = {3};
    bins at_plus_4 = {4};
    bins at_plus_5 = {5};
    bins at_plus_6 = {6};
    bins at_plus_7 = {7};
    bins at_plus_8 = {8};
    bins at_plus_9 = {9};
  }
  cp_event_clear_against_raise: coverpoint cover_collision_offset iff (cover_collision_kind == 3) {
    bins at_minus_2 = {-2}; bins at_minus_1 = {-1}; bins at_zero = {0}; bins at_plus_1 = {1};
  }
  cp_read_against_update: coverpoint cover_collision_offset iff (cover_collision_kind == 4) {
    bins at_minus_2 = {-2};
    bins at_minus_1 = {-1};
    bins at_zero = {0};
    bins at_plus_1 = {1};
    bins at_plus_2 = {2};
  }
  cp_mirror_clear_against_update: coverpoint cover_collision_offset iff (cover_collision_kind == 5) {
    bins at_minus_4 = {-4};
    bins at_minus_3 = {-3};
    bins at_minus_2 = {-2};
    bins at_minus_1 = {-1};
    bins at_zero = {0};
    bins at_plus_1 = {1};
    bins at_plus_2 = {2};
    bins at_plus_3 = {3};
  }
  cp_second_mirror_clear: coverpoint cover_collision_offset iff (cover_collision_kind == 6) {
    bins at_zero = {0}; bins at_plus_1 = {1}; bins at_plus_2 = {2};
  }
  cp_loop_hold_against_update: coverpoint cover_collision_offset iff (cover_collision_kind == 7) {
    bins at_minus_2 = {-2};
    bins at_minus_1 = {-1};
    bins at_zero = {0};
    bins at_plus_1 = {1};
    bins at_plus_2 = {2};
  }
  cp_second_loop_hold: coverpoint cover_collision_offset iff (cover_collision_kind == 8) {
    bins at_plus_1 = {1}; bins at_plus_2 = {2}; bins at_plus_3 = {3};
  }
endgroup

covergroup cg_regs_control;
  cp_control: coverpoint cover_control {
    bins commit_while_pending = {COVER_CONTROL_COMMIT_PENDING};
    bins restart_while_busy = {COVER_CONTROL_RESTART_BUSY};
    bins drain_while_busy = {COVER_CONTROL_DRAIN_BUSY};
    bins restart_at_completion = {COVER_CONTROL_RESTART_DONE};
    bins drain_at_completion = {COVER_CONTROL_DRAIN_DONE};
  }
endgroup

covergroup cg_regs_event;
  cp_raised: coverpoint cover_source {
    bins frame_lock_acquired = {0};
    bins frame_lock_lost = {1};
    bins phase_lock_lost = {2};
    bins slip = {3};
    bins constellation_change = {4};
    bins ambiguity = {5};
    bins false_lock_correction = {6};
    bins coefficient_clamp = {7};
  }
endgroup

covergroup cg_regs_interrupt;
  cp_source: coverpoint cover_source {
    bins frame_lock_acquired = {0};
    bins frame_lock_lost = {1};
    bins phase_lock_lost = {2};
    bins slip = {3};
    bins constellation_change = {4};
    bins ambiguity = {5};
    bins false_lock_correction = {6};
    bins coefficient_clamp = {7};
  }
endgroup

covergroup cg_regs_saturation;
  cp_counter: coverpoint cover_counter {
    bins slips = {COVER_COUNT_SLIPS};
    bins lock_losses = {COVER_COUNT_LOSSES};
    bins class_changes = {COVER_COUNT_CHANGES};
    bins ambiguous_verdicts = {COVER_COUNT_AMBIGUOUS};
    bins discards = {COVER_COUNT_DISCARDS};
    bins corrections = {COVER_COUNT_CORRECTIONS};
  }
endgroup

cg_regs_collision cover_regs_collision = new();
cg_regs_control cover_regs_control = new();
cg_regs_event cover_regs_event = new();
cg_regs_interrupt cover_regs_interrupt = new();
cg_regs_saturation cover_regs_saturation = new();

// Sample a collision that a test has placed
function automatic void cover_collision(input string name, input int offset);
  cover_collision_kind = -1;
  case (name)
    "COMMIT write against copy": cover_collision_kind = 0;
    "CFG write against copy": cover_collision_kind = 1;
    "CFG read behind copies": cover_collision_kind = 2;
    "raise against W1C": cover_collision_kind = 3;
    "read against update": cover_collision_kind = 4;
    "clear against update read": cover_collision_kind = 5;
    "second clear against update read": cover_collision_kind = 6;
    "LOOP_HOLD against update read": cover_collision_kind = 7;
    "second LOOP_HOLD against update read": cover_collision_kind = 8;
    default: ;
  endcase
  cover_collision_offset = offset;
  cover_regs_collision.sample();
endfunction

// Sample a CTRL write in its write cycle, before the model applies it
function automatic void cover_control_write(input int channel, input logic [31:0] data,
                                            input logic [3:0] strobe);
  if (!strobe[1]) return;
  if (data[8] && model_commit[channel]) begin
    cover_control = COVER_CONTROL_COMMIT_PENDING;
    cover_regs_control.sample();
  end
  if (data[9] && model_restart[channel]) begin
    cover_control = ingress_ctx_clear.valid && int'(ingress_ctx_clear.channel) == channel
        ? COVER_CONTROL_RESTART_DONE : COVER_CONTROL_RESTART_BUSY;
    cover_regs_control.sample();
  end
  if (data[10] && model_drain[channel]) begin
    cover_control = ingress_regs_drain_done_valid
        && int'(ingress_regs_drain_done_channel) == channel
        ? COVER_CONTROL_DRAIN_DONE : COVER_CONTROL_DRAIN_BUSY;
    cover_regs_control.sample();
  end
endfunction

// Sample raised events, interrupt sources and held counts once the model has stepped
always @(negedge clk) begin
  logic [15:0] counts[5];
  if (rst_sync_n && !model_in_reset) begin
    for (int c = 0; c < COVER_CHANNELS; c++) begin
      if (raised_last_edge[c] != '0) begin
        for (int b = 0; b < EVENT_WIDTH; b++) begin
          if (raised_last_edge[c][b]) begin
            cover_source = b;
            cover_regs_event.sample();
          end
        end
        counts = '{
            model_row[c].slips,
            model_row[c].lock_losses,
            model_row[c].class_changes,
            model_row[c].ambiguous_frames,
            model_row[c].corrections
        };
        for (int k = 0; k < 5; k++) begin
          if (counts[k] == 16'hFFFF && cover_last_count[c][k] == 16'hFFFF
              && raised_last_edge[c][k == 0 ? EVENT_SLIP : k == 1 ? EVENT_FRAME_LOCK_LOST
                                     : k == 2 ? EVENT_CONSTELLATION_CHANGE
                                     : k == 3 ? EVENT_AMBIGUITY : EVENT_FALSE_LOCK_CORRECTION]) begin
            cover_counter = k == 4 ? COVER_COUNT_CORRECTIONS : k;
            cover_regs_saturation.sample();
          end
          cover_last_count[c][k] = counts[k];
        end
      end
      if (model_irq_pin) begin
        for (int b = 0; b < EVENT_WIDTH; b++) begin
          if (model_event[c][b] && model_mask[c][b]) begin
            cover_source = b;
            cover_regs_interrupt.sample();
          end
        end
      end
    end
    if (model_discards == 32'hFFFF_FFFF && count_line_discarded[COUNT_DELAY-1] != 0) begin
      cover_counter = COVER_COUNT_DISCARDS;
      cover_regs_saturation.sample();
    end
  end
end
