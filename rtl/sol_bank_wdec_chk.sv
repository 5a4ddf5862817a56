// Assertions of the bank write decode.
// Checkers sample rst_n in disable iff, which the flops use asynchronously.
// verilator lint_off SYNCASYNCNET
module sol_bank_wdec_chk
  import sol_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input bank_write_t                 writer_bank_write,
    input bank_write_t [NUM_BANKS-1:0] wdec_bank_write
);

  logic [NUM_BANKS-1:0] bank_en;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_en[bank] = wdec_bank_write[bank].en;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // ONE BANK PER WRITE
  default disable iff (!rst_n); a_one_bank :
  assert property ($onehot0(bank_en));

  a_write_reaches_its_bank :
  assert property (writer_bank_write.en |-> bank_en[writer_bank_write.slot.bank]);

  a_write_unchanged :
  assert property (writer_bank_write.en |->
      wdec_bank_write[writer_bank_write.slot.bank] == writer_bank_write);

  a_no_write_without_request :
  assert property (!writer_bank_write.en |-> bank_en == '0);

endmodule

bind sol_tcam_top sol_bank_wdec_chk u_bank_wdec_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .writer_bank_write(writer_bank_write),
    .wdec_bank_write  (wdec_bank_write)
);
