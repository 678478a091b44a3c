// Transmit header encoder.
module msn_tx_hdr_encoder
  import msn_pkg::*;
(
    input  hdr_fields_t             i_fields,
    output logic        [HDR_W-1:0] o_header
);

  // HEADER LAYOUT
  localparam int FIELD_POS = ALIGN_W;
  localparam int PARITY_POS = FIELD_POS + HDR_FIELD_W;
  localparam int CODE_LEN = HDR_FIELD_W + HDR_BCH_PAR_W;
  localparam int TOTAL_POS = HDR_W - 1;

  typedef logic [HDR_BCH_PAR_W-1:0][HDR_FIELD_W-1:0] parity_masks_t;

  // Field bit k is the coefficient of x^(62-k), so its share of the remainder
  // is x^(62-k) mod g(x). Mask i collects the field bits that reach x^i.
  function automatic parity_masks_t parity_masks();
    parity_masks_t masks;
    logic [HDR_BCH_PAR_W:0] power;
    masks = '0;
    power = (HDR_BCH_PAR_W + 1)'(1);
    for (int exponent = 0; exponent < CODE_LEN; exponent++) begin
      if (exponent >= HDR_BCH_PAR_W) begin
        for (int i = 0; i < HDR_BCH_PAR_W; i++) begin
          masks[i][CODE_LEN-1-exponent] = power[i];
        end
      end
      power = power << 1;
      if (power[HDR_BCH_PAR_W]) power = power ^ HDR_GEN_POLY;
    end
    return masks;
  endfunction

  // Field bits whose codeword share has odd weight, counting the field bit itself
  function automatic logic [HDR_FIELD_W-1:0] total_mask(parity_masks_t masks);
    logic [HDR_FIELD_W-1:0] mask;
    mask = '1;
    for (int i = 0; i < HDR_BCH_PAR_W; i++) mask = mask ^ masks[i];
    return mask;
  endfunction

  localparam parity_masks_t PARITY_MASKS = parity_masks();
  localparam logic [HDR_FIELD_W-1:0] TOTAL_MASK = total_mask(PARITY_MASKS);

  logic [  HDR_FIELD_W-1:0] field_word;
  logic [HDR_BCH_PAR_W-1:0] remainder;

  assign field_word = i_fields;

  // REMAINDER
  always_comb begin
    for (int i = 0; i < HDR_BCH_PAR_W; i++) begin
      remainder[i] = ^(field_word & PARITY_MASKS[i]);
    end
  end

  // HEADER WORD
  always_comb begin
    o_header[FIELD_POS-1:0] = ALIGN_WORD;
    o_header[PARITY_POS-1:FIELD_POS] = field_word;
    for (int i = 0; i < HDR_BCH_PAR_W; i++) begin
      o_header[PARITY_POS+HDR_BCH_PAR_W-1-i] = remainder[i];
    end
    o_header[TOTAL_POS] = ^(field_word & TOTAL_MASK);
  end

  // ASSERTIONS
  if (PARITY_POS + HDR_BCH_PAR_W != TOTAL_POS) begin : g_layout_check
    $error("header field code does not fill bits 64 to 126");
  end

endmodule
