// Bound assertions of the ternary bank.
module sol_tcam_bank_chk #(
    parameter int BANK_ROWS = sol_pkg::BANK_ROWS
) (
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                 clk,
    input logic                                 rst_n,
    input sol_pkg::bank_key_t                   keybld_bank_key_q5,
    input logic                 [BANK_ROWS-1:0] bank_prio_match_q6,
    input sol_pkg::bank_write_t                 writer_bank_write,
    input logic                                 scrub_bank_read_en,
    input sol_pkg::row_idx_t                    scrub_bank_read_row,
    input sol_pkg::bank_read_t                  bank_scrub_read_data
    // verilator lint_on UNUSEDSIGNAL
);
  int group_rows;

  assign group_rows = 1 << writer_bank_write.width_log2;

  // OWN VIEW OF THE VALID BITS
  logic [BANK_ROWS-1:0] valid_view;
  logic [BANK_ROWS-1:0] searched_valid;  // valid bits the last search saw
  logic search_en_seen;
  logic read_en_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_view <= '0;
    end else if (writer_bank_write.en) begin
      for (int entry_row = 0; entry_row < sol_pkg::MAX_GROUP; entry_row++) begin
        if (entry_row < group_rows) begin
          valid_view[int'(writer_bank_write.slot.row) + entry_row] <=
              writer_bank_write.valid[entry_row];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched_valid <= '0;
      search_en_seen <= 1'b0;
      read_en_seen   <= 1'b0;
    end else begin
      searched_valid <= valid_view;
      search_en_seen <= keybld_bank_key_q5.en;
      read_en_seen   <= scrub_bank_read_en;
    end
  end

  // WRITE PORT
  write_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_bank_write.en |-> (int'(writer_bank_write.slot.row) & (group_rows - 1)) == 0)
  else $error("bank write to an unaligned group");

  write_width_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_bank_write.en |-> writer_bank_write.width_log2 <= 2'd2)
  else $error("bank write wider than four rows");

  write_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_bank_write.en |-> int'(writer_bank_write.slot.row) < BANK_ROWS)
  else $error("bank write past the last row");

  // KNOWN CONTROL
  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {keybld_bank_key_q5.en, writer_bank_write.en, scrub_bank_read_en}
  ))
  else $error("unknown enable at the bank");

  write_known :
  assert property (@(posedge clk) disable iff (!rst_n) writer_bank_write.en |-> !$isunknown(
      {
        writer_bank_write.slot,
        writer_bank_write.width_log2,
        writer_bank_write.valid,
        writer_bank_write.parity_invert
      }
  ))
  else $error("unknown bank write control");

  read_known :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_bank_read_en |-> !$isunknown(
      scrub_bank_read_row
  ))
  else $error("unknown scrub read row");

  read_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_bank_read_en |-> int'(scrub_bank_read_row) < BANK_ROWS)
  else $error("scrub read past the last row");

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bank_prio_match_q6, bank_scrub_read_data.valid}
  ))
  else $error("unknown match vector or read valid");

  // MATCH AND READ RULES
  match_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_prio_match_q6 & ~searched_valid) == '0)
  else $error("match reported for an invalid row");

  match_off_when_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) !search_en_seen |-> bank_prio_match_q6 == '0)
  else $error("match reported without a search");

  read_valid_follows_enable :
  assert property (@(posedge clk) disable iff (!rst_n) bank_scrub_read_data.valid == read_en_seen)
  else $error("scrub read valid out of step with its enable");

endmodule

bind sol_tcam_bank sol_tcam_bank_chk #(
    .BANK_ROWS(BANK_ROWS)
) u_sol_tcam_bank_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .keybld_bank_key_q5  (keybld_bank_key_q5),
    .bank_prio_match_q6  (bank_prio_match_q6),
    .writer_bank_write   (writer_bank_write),
    .scrub_bank_read_en  (scrub_bank_read_en),
    .scrub_bank_read_row (scrub_bank_read_row),
    .bank_scrub_read_data(bank_scrub_read_data)
);
