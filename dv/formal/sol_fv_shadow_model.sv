// Behavior of the shadow store without its code, for the writer proof.
module sol_fv_shadow_model
  import sol_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        read_en,
    input  slot_t                       read_slot,
    input  logic        [          1:0] read_width_log2,
    input  logic                        write_en,
    input  slot_t                       write_slot,
    input  logic        [          1:0] write_width_log2,
    input  logic        [MAX_GROUP-1:0] write_row_en,
    input  shadow_row_t [MAX_GROUP-1:0] write_rows,
    input  logic        [          1:0] write_flips,
    input  shadow_row_t [MAX_GROUP-1:0] filler_rows,
    output shadow_row_t [MAX_GROUP-1:0] rows_q,
    output logic        [MAX_GROUP-1:0] group_q,
    output logic                        access_ok
);
  localparam int NUM_WORDS = NUM_ROWS;
  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int READ_LATENCY = 3;  // RAM, code register, decode register

  function automatic int unsigned flat(slot_t slot, int offset);
    return int'(slot.bank) * BANK_ROWS + int'(slot.row) + offset;
  endfunction

  function automatic logic [LANE_W-1:0] group_mask(logic [1:0] width_log2);
    return LANE_W'((1 << width_log2) - 1);
  endfunction

  // WRITE STAGE
  // A write reaches the words one cycle after its request.
  logic stage_valid_q;
  slot_t stage_slot_q;
  logic [1:0] stage_width_log2_q;
  logic [MAX_GROUP-1:0] stage_row_en_q;
  shadow_row_t [MAX_GROUP-1:0] stage_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (write_en) begin
      stage_slot_q <= write_slot;
      stage_width_log2_q <= write_width_log2;
      stage_row_en_q <= write_row_en;
      stage_rows_q <= write_rows;
    end
  end

  // WORDS
  // A word read before any write since reset has no defined value, so it
  // is reported through access_ok rather than modeled.
  shadow_row_t [NUM_WORDS-1:0] word_q;
  logic [NUM_WORDS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (stage_valid_q) begin
      for (int row = 0; row < MAX_GROUP; row++) begin
        if (LANE_W'(row) <= group_mask(stage_width_log2_q) && stage_row_en_q[row]) begin
          written_q[flat(stage_slot_q, row)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      for (int row = 0; row < MAX_GROUP; row++) begin
        if (LANE_W'(row) <= group_mask(stage_width_log2_q) && stage_row_en_q[row]) begin
          word_q[flat(stage_slot_q, row)] <= stage_rows_q[row];
        end
      end
    end
  end

  // READ PIPE
  // Rows outside the group take the caller's filler, which is free in the
  // proof, so nothing downstream may depend on them.
  logic [READ_LATENCY-1:0] read_valid_q;
  shadow_row_t [READ_LATENCY-1:0][MAX_GROUP-1:0] read_rows_q;
  logic [READ_LATENCY-1:0][MAX_GROUP-1:0] read_group_q;
  shadow_row_t [MAX_GROUP-1:0] read_rows;
  logic [MAX_GROUP-1:0] read_group;
  logic read_defined;

  always_comb begin
    read_defined = 1'b1;
    for (int row = 0; row < MAX_GROUP; row++) begin
      read_group[row] = LANE_W'(row) <= group_mask(read_width_log2);
      read_rows[row]  = read_group[row] ? word_q[flat(read_slot, row)] : filler_rows[row];
      if (read_group[row]) read_defined = read_defined && written_q[flat(read_slot, row)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], read_en};
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_rows_q[0]  <= read_rows;
      read_group_q[0] <= read_group;
    end
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      if (read_valid_q[stage-1]) begin
        read_rows_q[stage]  <= read_rows_q[stage-1];
        read_group_q[stage] <= read_group_q[stage-1];
      end
    end
  end

  assign rows_q = read_rows_q[READ_LATENCY-1];
  assign group_q = read_group_q[READ_LATENCY-1];

  // The one-port RAMs take the staged write or a read in a cycle, and
  // injected flips would need the code that this model leaves out.
  assign access_ok = !(read_en && stage_valid_q) && (!read_en || read_defined)
      && (!write_en || write_flips == '0);

endmodule

`ifdef SOL_FV_SHADOW_MODEL
// The writer proof reads this in place of the shadow store.
module sol_shadow
  import sol_pkg::*;
#(
    parameter  int ROTATE_COPIES = 3,
    localparam int LANE_SELECTS  = MAX_GROUP * ROTATE_COPIES
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        writer_shadow_read_en,
    input  slot_t                       writer_shadow_read_slot,
    input  logic        [          1:0] writer_shadow_read_width_log2,
    input  logic                        writer_shadow_write_en,
    input  slot_t                       writer_shadow_write_slot,
    input  logic        [          1:0] writer_shadow_write_width_log2,
    input  logic        [MAX_GROUP-1:0] writer_shadow_write_row_en,
    // Rows are placed by the write slot here, and the rotation is only
    // checked against it.
    input  logic        [LANE_SELECTS-1:0][MAX_GROUP-1:0] writer_shadow_write_rotate,
    input  shadow_row_t [MAX_GROUP-1:0] writer_shadow_write_rows,
    input  logic        [          1:0] writer_shadow_write_flips,
    output shadow_row_t [MAX_GROUP-1:0] shadow_writer_rows_q,
    output logic        [MAX_GROUP-1:0] shadow_writer_single_error_q,
    output logic        [MAX_GROUP-1:0] shadow_writer_double_error_q
);
  (* anyseq *) shadow_row_t [MAX_GROUP-1:0] filler_rows;
  logic [MAX_GROUP-1:0] group_q;
  logic access_ok;

  sol_fv_shadow_model u_model (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_en         (writer_shadow_read_en),
      .read_slot       (writer_shadow_read_slot),
      .read_width_log2 (writer_shadow_read_width_log2),
      .write_en        (writer_shadow_write_en),
      .write_slot      (writer_shadow_write_slot),
      .write_width_log2(writer_shadow_write_width_log2),
      .write_row_en    (writer_shadow_write_row_en),
      .write_rows      (writer_shadow_write_rows),
      .write_flips     (writer_shadow_write_flips),
      .filler_rows     (filler_rows),
      .rows_q          (shadow_writer_rows_q),
      .group_q         (group_q),
      .access_ok       (access_ok)
  );

  // UNCORRECTABLE WORDS
  // With SOL_FV_SHADOW_UPSETS any word can turn uncorrectable in any cycle
  // and stays so until the write stage writes it again. Its reads report a
  // double error, as the decoder would.
  localparam int READ_LATENCY = 3;

  logic upset_en;
  logic [$clog2(NUM_ROWS)-1:0] upset_word;
  logic [NUM_ROWS-1:0] failed_q;
  logic stage_en_q;
  slot_t stage_slot_q;
  logic [1:0] stage_width_log2_q;
  logic [MAX_GROUP-1:0] stage_row_en_q;
  logic [MAX_GROUP-1:0] read_failed;
  logic [READ_LATENCY-1:0] read_valid_q;
  logic [READ_LATENCY-1:0][MAX_GROUP-1:0] read_failed_q;

`ifdef SOL_FV_SHADOW_UPSETS
  (* anyseq *) logic upset_free;
  (* anyseq *) logic [$clog2(NUM_ROWS)-1:0] upset_word_free;
  assign upset_en   = upset_free;
  assign upset_word = upset_word_free;
`else
  assign upset_en   = 1'b0;
  assign upset_word = '0;
`endif

  function automatic int unsigned flat(slot_t slot, int offset);
    return int'(slot.bank) * BANK_ROWS + int'(slot.row) + offset;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_en_q <= 1'b0;
      failed_q <= '0;
      read_valid_q <= '0;
    end else begin
      stage_en_q <= writer_shadow_write_en;
      if (stage_en_q) begin
        for (int row = 0; row < MAX_GROUP; row++) begin
          if (row < (1 << stage_width_log2_q) && stage_row_en_q[row]) begin
            failed_q[flat(stage_slot_q, row)] <= 1'b0;
          end
        end
      end
      if (upset_en) failed_q[upset_word] <= 1'b1;
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], writer_shadow_read_en};
    end
  end

  always_ff @(posedge clk) begin
    if (writer_shadow_write_en) begin
      stage_slot_q <= writer_shadow_write_slot;
      stage_width_log2_q <= writer_shadow_write_width_log2;
      stage_row_en_q <= writer_shadow_write_row_en;
    end
  end

  always_comb begin
    for (int row = 0; row < MAX_GROUP; row++) begin
      read_failed[row] = row < (1 << writer_shadow_read_width_log2)
          && failed_q[flat(writer_shadow_read_slot, row)];
    end
  end

  always_ff @(posedge clk) begin
    if (writer_shadow_read_en) read_failed_q[0] <= read_failed;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      if (read_valid_q[stage-1]) read_failed_q[stage] <= read_failed_q[stage-1];
    end
  end

  assign shadow_writer_single_error_q = '0;
  assign shadow_writer_double_error_q = read_failed_q[READ_LATENCY-1];

  shadow_access_ok :
  assert property (@(posedge clk) !rst_n || access_ok);

  // ROTATION
  logic rotate_ok;

  always_comb begin
    rotate_ok = 1'b1;
    for (int select = 0; select < LANE_SELECTS; select++) begin
      if (writer_shadow_write_rotate[select] !=
          MAX_GROUP'(1) << writer_shadow_write_slot.row[$clog2(MAX_GROUP)-1:0]) begin
        rotate_ok = 1'b0;
      end
    end
  end

  shadow_rotate_of_slot :
  assert property (@(posedge clk) !rst_n || !writer_shadow_write_en || rotate_ok);

endmodule
`endif
