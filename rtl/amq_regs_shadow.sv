// Shadow capture of taps, tones, level and MSE

module amq_regs_shadow
  import amq_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      capture,
    // live values
    input  coef_t     ffe_coef        [FFE_TAPS],
    input  dfe_coef_t dfe_coef        [DFE_TAPS],
    input  level_t    level,
    input  mse_t      mse,
    input  freq_t     tone_freq       [   CELLS],
    input  weight_t   tone_weight_re  [   CELLS],
    input  weight_t   tone_weight_im  [   CELLS],
    // captured values
    output coef_t     shadow_ffe      [FFE_TAPS],
    output dfe_coef_t shadow_dfe      [DFE_TAPS],
    output level_t    shadow_level,
    output mse_t      shadow_mse,
    output freq_t     shadow_freq     [   CELLS],
    output weight_t   shadow_weight_re[   CELLS],
    output weight_t   shadow_weight_im[   CELLS]
);

  // Capture the register outputs, which still hold the values from before
  // any update landing at this edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_ffe <= '{default: '0};
      shadow_dfe <= '{default: '0};
      shadow_level <= '0;
      shadow_mse <= '0;
      shadow_freq <= '{default: '0};
      shadow_weight_re <= '{default: '0};
      shadow_weight_im <= '{default: '0};
    end else if (capture) begin
      shadow_ffe <= ffe_coef;
      shadow_dfe <= dfe_coef;
      shadow_level <= level;
      shadow_mse <= mse;
      shadow_freq <= tone_freq;
      shadow_weight_re <= tone_weight_re;
      shadow_weight_im <= tone_weight_im;
    end
  end

endmodule
