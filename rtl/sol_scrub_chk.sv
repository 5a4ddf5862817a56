// Assertions on the scrub's read port, its writer handshakes and its start.
module sol_scrub_chk
  import sol_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       writer_scrub_init_done,
    input logic                       csr_scrub_bank_en,
    input logic                       csr_scrub_shadow_en,
    input logic       [NUM_BANKS-1:0] scrub_bank_read_en,
    input row_idx_t                   scrub_bank_read_row,
    input bank_read_t [NUM_BANKS-1:0] bank_scrub_read_data,
    input logic                       scrub_writer_refresh_valid,
    input logic                       writer_scrub_refresh_ready,
    input slot_t                      scrub_writer_refresh_slot,
    input logic                       scrub_writer_fix_valid,
    input logic                       writer_scrub_fix_ready,
    input slot_t                      scrub_writer_fix_slot,
    input logic                       scrub_csr_parity_err,
    input slot_t                      scrub_csr_parity_slot,
    input logic                       scrub_csr_bank_pass
);

  localparam int LANE_W = $clog2(MAX_GROUP);

  logic out_of_reset_q;
  logic refresh_accept;
  logic refresh_held_q;  // request left waiting last cycle
  row_idx_t returned_row_q;
  logic [NUM_BANKS-1:0] returned_bad;
  logic [NUM_BANKS-1:0] bad_once_q;
  logic [NUM_BANKS-1:0] bad_twice_q;
  row_idx_t [NUM_BANKS-1:0] bad_row_q;

  assign refresh_accept = scrub_writer_refresh_valid && writer_scrub_refresh_ready;

  // The assertions are disabled by this flop rather than by rst_n, so that
  // rst_n is never used as data next to its use as an asynchronous reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_held_q <= 1'b0;
    end else begin
      refresh_held_q <= scrub_writer_refresh_valid && !writer_scrub_refresh_ready;
    end
  end

  // BAD ROW RECORD
  // Each bank keeps the row of its last bad read and whether the read before
  // it was bad on the same row. An accepted refresh clears its bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_row_q <= '0;
    end else if (|scrub_bank_read_en) begin
      returned_row_q <= scrub_bank_read_row;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    assign returned_bad[bank] = (^{
        bank_scrub_read_data[bank].x,
        bank_scrub_read_data[bank].y,
        bank_scrub_read_data[bank].row_valid
    }) != bank_scrub_read_data[bank].parity;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bad_once_q[bank]  <= 1'b0;
        bad_twice_q[bank] <= 1'b0;
        bad_row_q[bank]   <= '0;
      end else if (refresh_accept && scrub_writer_refresh_slot.bank == bank_idx_t'(bank)) begin
        bad_once_q[bank]  <= 1'b0;
        bad_twice_q[bank] <= 1'b0;
      end else if (bank_scrub_read_data[bank].valid) begin
        bad_once_q[bank] <= returned_bad[bank];
        bad_twice_q[bank] <= returned_bad[bank] && bad_once_q[bank]
            && bad_row_q[bank] == returned_row_q;
        bad_row_q[bank] <= returned_row_q;
      end
    end
  end

  // Set at the first clock edge; a checker variable, so a start value is fine
  bit ticked_q;
  initial ticked_q = 1'b0;
  always @(posedge clk) ticked_q <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  // A design that starts from random values has not applied its reset
  // before the first clock edge
  default disable iff (!out_of_reset_q || !ticked_q);

  // START
  a_idle_before_init :
  assert property (!writer_scrub_init_done |->
      scrub_bank_read_en == '0 && !scrub_writer_refresh_valid && !scrub_writer_fix_valid);

  // BANK READS
  a_read_enabled :
  assert property (scrub_bank_read_en != '0 |-> $past(csr_scrub_bank_en));

  a_read_row_range :
  assert property (scrub_bank_read_en != '0 |-> int'(scrub_bank_read_row) < BANK_ROWS);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_return
    a_read_data_valid :
    assert property (bank_scrub_read_data[bank].valid == $past(scrub_bank_read_en[bank]));
  end

  // REFRESH HANDSHAKE
  a_refresh_valid_known :
  assert property (!$isunknown(scrub_writer_refresh_valid));

  a_refresh_stable :
  assert property (scrub_writer_refresh_valid && !writer_scrub_refresh_ready |=>
      scrub_writer_refresh_valid && $stable(
      scrub_writer_refresh_slot
  ));

  a_refresh_enabled :
  assert property (scrub_writer_refresh_valid && !refresh_held_q |-> $past(csr_scrub_bank_en));

  a_refresh_slot_range :
  assert property (scrub_writer_refresh_valid |-> int'(scrub_writer_refresh_slot.bank) < NUM_BANKS);

  a_refresh_found_twice :
  assert property (scrub_writer_refresh_valid |->
      bad_twice_q[scrub_writer_refresh_slot.bank]
      && bad_row_q[scrub_writer_refresh_slot.bank] == scrub_writer_refresh_slot.row);

  a_parity_err_at_accept :
  assert property (scrub_csr_parity_err == $past(refresh_accept));

  a_parity_slot :
  assert property (scrub_csr_parity_err |-> scrub_csr_parity_slot == $past(
      scrub_writer_refresh_slot
  ));

  // FIX HANDSHAKE
  a_fix_valid_known :
  assert property (!$isunknown(scrub_writer_fix_valid));

  a_fix_stable :
  assert property (scrub_writer_fix_valid && !writer_scrub_fix_ready |=>
      scrub_writer_fix_valid && $stable(
      scrub_writer_fix_slot
  ));

  a_fix_enabled :
  assert property ($rose(scrub_writer_fix_valid) |-> $past(csr_scrub_shadow_en));

  a_fix_slot_quad :
  assert property (scrub_writer_fix_valid |->
      scrub_writer_fix_slot.row[LANE_W-1:0] == '0
      && int'(scrub_writer_fix_slot.bank) < NUM_BANKS);

  // PASSES
  a_bank_pass_pulse :
  assert property (scrub_csr_bank_pass |=> !scrub_csr_bank_pass);

endmodule

bind sol_scrub sol_scrub_chk u_scrub_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .writer_scrub_init_done    (writer_scrub_init_done),
    .csr_scrub_bank_en         (csr_scrub_bank_en),
    .csr_scrub_shadow_en       (csr_scrub_shadow_en),
    .scrub_bank_read_en        (scrub_bank_read_en),
    .scrub_bank_read_row       (scrub_bank_read_row),
    .bank_scrub_read_data      (bank_scrub_read_data),
    .scrub_writer_refresh_valid(scrub_writer_refresh_valid),
    .writer_scrub_refresh_ready(writer_scrub_refresh_ready),
    .scrub_writer_refresh_slot (scrub_writer_refresh_slot),
    .scrub_writer_fix_valid    (scrub_writer_fix_valid),
    .writer_scrub_fix_ready    (writer_scrub_fix_ready),
    .scrub_writer_fix_slot     (scrub_writer_fix_slot),
    .scrub_csr_parity_err      (scrub_csr_parity_err),
    .scrub_csr_parity_slot     (scrub_csr_parity_slot),
    .scrub_csr_bank_pass       (scrub_csr_bank_pass)
);
