// SECDED encoder and decoder pairs at the two widths in use.
module tb_secded
  import sol_pkg::*;
#(
    localparam int SHADOW_CODE_W = SHADOW_DATA_W + $clog2(
        SHADOW_DATA_W + $clog2(SHADOW_DATA_W + 1) + 1
    ) + 1
) (
    input  logic [    AD_WORD_W-1:0] ad_data,
    input  logic [    AD_CODE_W-1:0] ad_flip,
    output logic [    AD_CODE_W-1:0] ad_code,
    output logic [    AD_WORD_W-1:0] ad_fixed,
    output logic                     ad_single_error,
    output logic                     ad_double_error,
    input  logic [SHADOW_DATA_W-1:0] shadow_data,
    input  logic [SHADOW_CODE_W-1:0] shadow_flip,
    output logic [SHADOW_CODE_W-1:0] shadow_code,
    output logic [SHADOW_DATA_W-1:0] shadow_fixed,
    output logic                     shadow_single_error,
    output logic                     shadow_double_error
);

  // ASSOCIATED DATA
  sol_secded_enc #(
      .DATA_W(AD_WORD_W)
  ) u_ad_enc (
      .data(ad_data),
      .code(ad_code)
  );

  sol_secded_dec #(
      .DATA_W(AD_WORD_W)
  ) u_ad_dec (
      .code        (ad_code ^ ad_flip),
      .data        (ad_fixed),
      .single_error(ad_single_error),
      .double_error(ad_double_error)
  );

  // SHADOW WORD
  sol_secded_enc #(
      .DATA_W(SHADOW_DATA_W)
  ) u_shadow_enc (
      .data(shadow_data),
      .code(shadow_code)
  );

  sol_secded_dec #(
      .DATA_W(SHADOW_DATA_W)
  ) u_shadow_dec (
      .code        (shadow_code ^ shadow_flip),
      .data        (shadow_fixed),
      .single_error(shadow_single_error),
      .double_error(shadow_double_error)
  );

endmodule
