// Configuration RAM checker
module jd_regs_config_checker
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_valid,
    input logic                        host_write_valid,
    input logic                        host_read_request,
    input logic                        host_read_grant,
    input logic         [CHANNELS-1:0] enable,
    input logic         [CHANNELS-1:0] commit_pending,
    input config_read_t                ingress_regs_config_read,
    input logic         [CHANNELS-1:0] ingress_regs_busy,
    input logic                        clear_valid,
    input logic                        issue_copy,
    input logic                        clear_copy,
    input logic                        engine_copy,
    input logic         [CHANNELS-1:0] engine_candidates,
    input channel_t                    engine_channel,
    input logic                        copy_valid,
    input channel_t                    copy_channel,
    input logic         [CHANNELS-1:0] copy_onehot,
    input logic                        copy_s1,
    input channel_t                    copy_channel_s1,
    input logic                        active_read_enable,
    input logic                        active_write_enable,
    input channel_t                    active_write_address
);

  // One user per RAM port and cycle
  shadow_read_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {issue_copy, clear_copy, engine_copy, host_read_grant}
  ));

  shadow_write_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid && host_write_valid));

  active_write_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid && copy_s1));

  // Never read an active row in the cycle it is written, which would return the old row
  active_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_read_enable && active_write_enable
      |-> ingress_regs_config_read.channel != active_write_address);

  // The ingress keeps a copy-flagged issue out of a clear cycle
  no_issue_copy_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_config_read.valid && ingress_regs_config_read.copy
      |-> !clear_valid);

  // No issue read during the sweep
  no_issue_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !ingress_regs_config_read.valid);

  // Copy a channel's commit only while it is pending
  issue_copy_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_copy |-> commit_pending[ingress_regs_config_read.channel]);

  // Make the engine copy for the lowest idle, disabled channel
  engine_copy_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_copy |-> !enable[engine_channel] && !ingress_regs_busy[engine_channel]
      && commit_pending[engine_channel]);

  engine_copy_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_copy |-> (engine_candidates & ((CHANNELS'(1) << engine_channel) - 1'b1)) == '0);

  // Name the copied channel in both forms
  copy_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_onehot == (copy_valid ? CHANNELS'(1) << copy_channel : '0));

  // Write the active row in the cycle after every copy
  active_written_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |=> active_write_enable && active_write_address == $past(
      copy_channel
  ) && copy_channel_s1 == $past(
      copy_channel
  ));

  // Let a waiting host read through once the copies stop
  host_read_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_request && !copy_valid |-> host_read_grant);

  // Port sharing seen
  host_read_delayed :
  cover property (@(posedge clk) disable iff (!rst_n) host_read_request && copy_valid);

  engine_copy_seen :
  cover property (@(posedge clk) disable iff (!rst_n) engine_copy);

  clear_copy_seen :
  cover property (@(posedge clk) disable iff (!rst_n) clear_copy);

  issue_copy_seen :
  cover property (@(posedge clk) disable iff (!rst_n) issue_copy);

endmodule

bind jd_regs_config jd_regs_config_checker #(
    .CHANNELS(CHANNELS)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .init_valid              (init_valid),
    .host_write_valid        (host_write_valid),
    .host_read_request       (host_read_request),
    .host_read_grant         (host_read_grant),
    .enable                  (enable),
    .commit_pending          (commit_pending),
    .ingress_regs_config_read(ingress_regs_config_read),
    .ingress_regs_busy       (ingress_regs_busy),
    .clear_valid             (ingress_ctx_clear.valid),
    .issue_copy              (issue_copy),
    .clear_copy              (clear_copy),
    .engine_copy             (engine_copy),
    .engine_candidates       (engine_candidates),
    .engine_channel          (engine_channel),
    .copy_valid              (copy_valid),
    .copy_channel            (copy_channel),
    .copy_onehot             (copy_onehot),
    .copy_s1                 (copy_s1),
    .copy_channel_s1         (copy_channel_s1),
    .active_read_enable      (active_read_enable),
    .active_write_enable     (active_write_enable),
    .active_write_address    (active_write_address)
);
