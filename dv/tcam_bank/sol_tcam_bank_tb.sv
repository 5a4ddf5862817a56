// Bank testbench top with flat ports and the upstream stage registers.
module sol_tcam_bank_tb
  import sol_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           key_en,
    input  logic     [MAX_GROUP*ROW_W-1:0] key_lanes,
    input  logic                           write_en,
    input  row_idx_t                       write_row,
    input  logic     [                1:0] write_width_log2,
    input  logic     [      MAX_GROUP-1:0] write_valid,
    input  logic     [MAX_GROUP*ROW_W-1:0] write_x,
    input  logic     [MAX_GROUP*ROW_W-1:0] write_y,
    input  logic                           write_parity_invert,
    input  logic                           read_en,
    input  row_idx_t                       read_row,
    output logic     [      BANK_ROWS-1:0] match,
    output logic                           read_valid,
    output logic                           read_row_valid,
    output logic     [          ROW_W-1:0] read_x,
    output logic     [          ROW_W-1:0] read_y,
    output logic                           read_parity
);
  // UPSTREAM REGISTERS
  // The key, the write and the read request reach the bank from flops on
  // the same clock, as they do from the key builder, the writer and the
  // scrub, so the same-edge ordering of the gated row flops is exercised.
  bank_key_t keybld_bank_key_q5;
  bank_write_t writer_bank_write;
  logic scrub_bank_read_en;
  row_idx_t scrub_bank_read_row;
  bank_read_t bank_scrub_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_bank_key_q5.en <= 1'b0;
      writer_bank_write.en <= 1'b0;
      scrub_bank_read_en <= 1'b0;
    end else begin
      keybld_bank_key_q5.en <= key_en;
      writer_bank_write.en <= write_en;
      scrub_bank_read_en <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    keybld_bank_key_q5.lane <= key_lanes;
    writer_bank_write.slot.bank <= '0;
    writer_bank_write.slot.row <= write_row;
    writer_bank_write.width_log2 <= write_width_log2;
    writer_bank_write.valid <= write_valid;
    writer_bank_write.x <= write_x;
    writer_bank_write.y <= write_y;
    writer_bank_write.parity_invert <= write_parity_invert;
    scrub_bank_read_row <= read_row;
  end

  sol_tcam_bank u_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .keybld_bank_key_q5  (keybld_bank_key_q5),
      .bank_prio_match_q6  (match),
      .writer_bank_write   (writer_bank_write),
      .scrub_bank_read_en  (scrub_bank_read_en),
      .scrub_bank_read_row (scrub_bank_read_row),
      .bank_scrub_read_data(bank_scrub_read_data)
  );

  assign read_valid = bank_scrub_read_data.valid;
  assign read_row_valid = bank_scrub_read_data.row_valid;
  assign read_x = bank_scrub_read_data.x;
  assign read_y = bank_scrub_read_data.y;
  assign read_parity = bank_scrub_read_data.parity;

endmodule
