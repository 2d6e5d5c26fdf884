// Timing NCO checker
module jd_timing_nco_checker
  import jd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active_s2,
    input logic first_s2,
    input logic second_s2,
    input logic active_s3,
    input logic strobe_s3,
    input logic mid_s3
);

  // One interpolant at most, and only the strobe of a stuff
  stuff_keeps_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_s2 && second_s2 |=> strobe_s3 && !mid_s3)
  else $error("stuff without its strobe");

  second_needs_first :
  assert property (@(posedge clk) disable iff (!rst_n) active_s2 && second_s2 |-> first_s2)
  else $error("second instant without a first");

  skip_without_interpolant :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_s2 && !first_s2 |=> !strobe_s3 && !mid_s3)
  else $error("skip with an interpolant");

  single_interpolant :
  assert property (@(posedge clk) disable iff (!rst_n) active_s3 |-> !(strobe_s3 && mid_s3))
  else $error("strobe and mid-symbol interpolant in one pass");

  // Traffic seen
  stuff_seen :
  cover property (@(posedge clk) disable iff (!rst_n) active_s2 && second_s2);

  skip_seen :
  cover property (@(posedge clk) disable iff (!rst_n) active_s2 && !first_s2);

endmodule

bind jd_timing_nco jd_timing_nco_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .active_s2(active_s2),
    .first_s2 (first_s2),
    .second_s2(second_s2),
    .active_s3(active_s3),
    .strobe_s3(strobe_s3),
    .mid_s3   (mid_s3)
);
