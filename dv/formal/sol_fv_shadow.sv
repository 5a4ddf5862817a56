// Proof harness of the shadow store against the uncoded model used in the writer proof.
module sol_fv_shadow
  import sol_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        read_en,
    input row_idx_t                    read_row,
    input logic        [          1:0] read_width_log2,
    input logic                        write_en,
    input row_idx_t                    write_row,
    input logic        [          1:0] write_width_log2,
    input logic        [MAX_GROUP-1:0] write_row_en,
    input shadow_row_t [MAX_GROUP-1:0] write_rows,
    input shadow_row_t [MAX_GROUP-1:0] filler_rows,
    input shadow_row_t                 code_data
);
  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int READ_LATENCY = 3;
  localparam int ROTATE_COPIES = 3;

  // The rows are aligned here rather than assumed.
  slot_t read_slot;
  slot_t write_slot;
  logic [MAX_GROUP-1:0] write_rotate;

  assign read_slot  = '{bank: '0, row: read_row & ~row_idx_t'((1 << read_width_log2) - 1)};
  assign write_slot = '{bank: '0, row: write_row & ~row_idx_t'((1 << write_width_log2) - 1)};
  assign write_rotate = MAX_GROUP'(1) << write_slot.row[LANE_W-1:0];

  // DESIGN AND MODEL
  shadow_row_t [MAX_GROUP-1:0] shadow_writer_rows_q;
  logic [MAX_GROUP-1:0] shadow_writer_single_error_q;
  logic [MAX_GROUP-1:0] shadow_writer_double_error_q;
  shadow_row_t [MAX_GROUP-1:0] model_rows_q;
  logic [MAX_GROUP-1:0] model_group_q;
  logic access_ok;

  sol_shadow #(
      .ROTATE_COPIES(ROTATE_COPIES)
  ) u_shadow (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .writer_shadow_read_en         (read_en),
      .writer_shadow_read_slot       (read_slot),
      .writer_shadow_read_width_log2 (read_width_log2),
      .writer_shadow_write_en        (write_en),
      .writer_shadow_write_slot      (write_slot),
      .writer_shadow_write_width_log2(write_width_log2),
      .writer_shadow_write_row_en    (write_row_en),
      .writer_shadow_write_rotate    ({(MAX_GROUP * ROTATE_COPIES) {write_rotate}}),
      .writer_shadow_write_rows      (write_rows),
      .writer_shadow_write_flips     (2'd0),
      .shadow_writer_rows_q          (shadow_writer_rows_q),
      .shadow_writer_single_error_q  (shadow_writer_single_error_q),
      .shadow_writer_double_error_q  (shadow_writer_double_error_q)
  );

  sol_fv_shadow_model u_model (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_en         (read_en),
      .read_slot       (read_slot),
      .read_width_log2 (read_width_log2),
      .write_en        (write_en),
      .write_slot      (write_slot),
      .write_width_log2(write_width_log2),
      .write_row_en    (write_row_en),
      .write_rows      (write_rows),
      .write_flips     (2'd0),
      .filler_rows     (filler_rows),
      .rows_q          (model_rows_q),
      .group_q         (model_group_q),
      .access_ok       (access_ok)
  );

  // ENVIRONMENT
  // One access a cycle, and reads only of words written since reset, as
  // the writer's initialization ensures.
  environment_access :
  assume property (@(posedge clk) !rst_n || access_ok);
  environment_width :
  assume property (@(posedge clk) read_width_log2 <= 2'd2 && write_width_log2 <= 2'd2);

`ifdef FORMAL
  // Stored words take few values here, because the solver is slow on the
  // code's XOR trees through the RAM. The code itself is checked below for
  // every data word.
  logic small_rows;

  always_comb begin
    small_rows = 1'b1;
    for (int row = 0; row < MAX_GROUP; row++) begin
      small_rows = small_rows && write_rows[row].owner == '0 && write_rows[row].ad == '0
          && write_rows[row].y == '0;
    end
  end

  environment_small_rows :
  assume property (@(posedge clk) small_rows);
`endif

  // PROPERTIES
  logic [READ_LATENCY-1:0] read_q;
  logic read_done_q;
  logic rows_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      read_done_q <= 1'b0;
    end else begin
      read_q <= {read_q[READ_LATENCY-2:0], read_en};
      read_done_q <= read_done_q || read_q[READ_LATENCY-1];
    end
  end

  always_comb begin
    rows_ok = 1'b1;
    for (int row = 0; row < MAX_GROUP; row++) begin
      if (model_group_q[row]) begin
        rows_ok = rows_ok && shadow_writer_rows_q[row] == model_rows_q[row]
            && !shadow_writer_single_error_q[row] && !shadow_writer_double_error_q[row];
      end else begin
        rows_ok = rows_ok && !shadow_writer_single_error_q[row]
            && !shadow_writer_double_error_q[row];
      end
    end
  end

  shadow_read_returns_written :
  assert property (@(posedge clk) !rst_n || !read_done_q || rows_ok);

  // The code returns every data word unchanged and flags no error.
  logic [SHADOW_CODE_W-1:0] code_word;
  shadow_row_t code_decoded;
  logic code_single;
  logic code_double;

  sol_secded_enc #(
      .DATA_W(SHADOW_DATA_W)
  ) u_enc (
      .data(code_data),
      .code(code_word)
  );

  sol_secded_dec #(
      .DATA_W(SHADOW_DATA_W)
  ) u_dec (
      .code        (code_word),
      .data        (code_decoded),
      .single_error(code_single),
      .double_error(code_double)
  );

  logic code_ok;
  logic checks_ok;

  assign code_ok   = code_decoded == code_data && !code_single && !code_double;
  assign checks_ok = (!read_done_q || rows_ok) && code_ok;

  shadow_code_lossless :
  assert property (@(posedge clk) code_ok);

`ifndef FORMAL
  // SIMULATION FORMS
  sva_read_returns_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> ##READ_LATENCY rows_ok);
`endif

  // COVER
  // The write stage takes the RAMs in the cycle after the request, so the
  // earliest read of the written words comes two cycles after it.
  cover_read_after_write :
  cover property (@(posedge clk) rst_n && read_q[READ_LATENCY-1] && model_group_q == 4'b1111
      && $past(
      write_en && write_slot.row == read_slot.row, READ_LATENCY + 2
  ));

`ifdef FORMAL
  // RESET
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_start_q <= 1'b0;
  end

  always_comb begin
    if (formal_start_q) assume (!rst_n);
  end
`endif

endmodule
