// Extended Hamming (SECDED) decoder with single-bit correction.
module sol_secded_dec #(
    parameter  int DATA_W  = 24,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_error,
    output logic              double_error
);

  localparam int LAST_POS = DATA_W + CHECK_W;

  // Same layout as sol_secded_enc
  function automatic int data_pos(int data_bit);
    int bit_index = 0;
    int pos = 3;
    for (pos = 3; bit_index <= data_bit; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        bit_index++;
      end
    end
    return pos - 1;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(int check);
    logic [DATA_W-1:0] mask;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      mask[data_bit] = 1'((data_pos(data_bit) >> check) & 1);
    end
    return mask;
  endfunction

  logic [DATA_W-1:0] data_in;
  logic [CHECK_W-1:0] check_in;
  logic [CHECK_W-1:0] syndrome;
  logic parity_error;
  logic syndrome_past_end;

  assign data_in  = code[DATA_W-1:0];
  assign check_in = code[DATA_W+:CHECK_W];

  // SYNDROME
  for (genvar check = 0; check < CHECK_W; check++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = check_mask(check);
    assign syndrome[check] = check_in[check] ^ (^(data_in & MASK));
  end

  assign parity_error = ^code;

  // A syndrome past the last code position can only come from three or more
  // flips, so it is reported as uncorrectable.
  if (LAST_POS < 2 ** CHECK_W - 1) begin : g_past_end
    assign syndrome_past_end = syndrome > CHECK_W'(LAST_POS);
  end else begin : g_no_past_end
    assign syndrome_past_end = 1'b0;
  end

  assign single_error = parity_error && !syndrome_past_end;
  assign double_error = (!parity_error && syndrome != '0) || (parity_error && syndrome_past_end);

  // CORRECTION
  for (genvar data_bit = 0; data_bit < DATA_W; data_bit++) begin : g_correct
    localparam logic [CHECK_W-1:0] POS = CHECK_W'(data_pos(data_bit));
    assign data[data_bit] = data_in[data_bit] ^ (parity_error && syndrome == POS);
  end

endmodule
