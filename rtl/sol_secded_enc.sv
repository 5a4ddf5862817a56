// Extended Hamming (SECDED) encoder.
module sol_secded_enc #(
    parameter  int DATA_W  = 24,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // The code word is {overall parity, check bits, data}. Data bit k sits at
  // the k-th Hamming position that is not a power of two.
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

  logic [CHECK_W-1:0] check_bits;

  for (genvar check = 0; check < CHECK_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(check);
    assign check_bits[check] = ^(data & MASK);
  end

  assign code = {^{check_bits, data}, check_bits, data};

endmodule
