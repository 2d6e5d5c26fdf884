// Sign pairs into the frame sync

// Hand over a sign pair with every frame pass, which the disabled corrector ignores. The pair
// comes from the pass's counts. Include this file after the stimulus process, so that the
// stimulus keeps its random seed.
logic sign_frame_s10;
iq_signs_t signs_s11;

assign sign_frame_s10 = derotator_frame_pass_s10.valid && derotator_frame_pass_s10.strobe
    && !derotator_frame_pass_s10.drain;

always @(posedge clk) begin
  signs_s11 <= '{
      valid: sign_frame_s10,
      channel: derotator_frame_pass_s10.channel,
      locked: derotator_frame_pass_s10.symbol_count[0],
      pair_re: iq_pair_t'(int'(derotator_frame_pass_s10.symbol_count) % 5 - 2),
      pair_im: iq_pair_t'(int'(derotator_frame_pass_s10.sample_count) % 5 - 2)
  };
  detector_frame_iq_s12 <= signs_s11;
end
