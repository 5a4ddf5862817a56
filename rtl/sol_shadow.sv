// Shadow store of every bank row, four row-interleaved SECDED RAMs.
module sol_shadow
  import sol_pkg::*;
#(
    parameter  int ROTATE_COPIES = 3,                         // copies of the lane base per lane
    localparam int LANE_SELECTS  = MAX_GROUP * ROTATE_COPIES
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          writer_shadow_read_en,
    input  slot_t                                         writer_shadow_read_slot,
    input  logic        [             1:0]                writer_shadow_read_width_log2,
    input  logic                                          writer_shadow_write_en,
    input  slot_t                                         writer_shadow_write_slot,
    input  logic        [             1:0]                writer_shadow_write_width_log2,
    input  logic        [   MAX_GROUP-1:0]                writer_shadow_write_row_en,
    input  logic        [LANE_SELECTS-1:0][MAX_GROUP-1:0] writer_shadow_write_rotate,
    input  shadow_row_t [   MAX_GROUP-1:0]                writer_shadow_write_rows,
    input  logic        [             1:0]                writer_shadow_write_flips,
    output shadow_row_t [   MAX_GROUP-1:0]                shadow_writer_rows_q,
    output logic        [   MAX_GROUP-1:0]                shadow_writer_single_error_q,
    output logic        [   MAX_GROUP-1:0]                shadow_writer_double_error_q
);

  localparam int NUM_QUADS = NUM_ROWS / MAX_GROUP;
  localparam int QUAD_W = (NUM_QUADS > 1) ? $clog2(NUM_QUADS) : 1;
  localparam int LANE_W = $clog2(MAX_GROUP);

  typedef logic [SHADOW_CODE_W-1:0] code_t;

  function automatic logic [QUAD_W-1:0] quad_of(slot_t slot);
    return QUAD_W'({slot.bank, slot.row[ROW_IDX_W-1:LANE_W]});
  endfunction

  function automatic logic [MAX_GROUP-1:0] group_mask(logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return 4'b0001;
      2'd1:    return 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  // Group row i of a group based at lane b sits in RAM lane b + i.
  function automatic logic [MAX_GROUP-1:0] lane_mask(logic [LANE_W-1:0] lane_base,
                                                     logic [1:0] width_log2);
    return group_mask(width_log2) << lane_base;
  endfunction

  // WRITE STAGE
  logic stage_write_valid;
  logic [QUAD_W-1:0] stage_write_quad;
  logic [MAX_GROUP-1:0] stage_write_lanes;
  code_t [MAX_GROUP-1:0] stage_write_code;

  sol_writer_stage #(
      .QUAD_W       (QUAD_W),
      .ROTATE_COPIES(ROTATE_COPIES)
  ) u_stage (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .writer_stage_write_en        (writer_shadow_write_en),
      .writer_stage_write_quad      (quad_of(writer_shadow_write_slot)),
      .writer_stage_write_lane_base (writer_shadow_write_slot.row[LANE_W-1:0]),
      .writer_stage_write_width_log2(writer_shadow_write_width_log2),
      .writer_stage_write_row_en    (writer_shadow_write_row_en),
      .writer_stage_write_rotate    (writer_shadow_write_rotate),
      .writer_stage_write_rows      (writer_shadow_write_rows),
      .writer_stage_write_flips     (writer_shadow_write_flips),
      .stage_ram_write_valid_q      (stage_write_valid),
      .stage_ram_write_quad_q       (stage_write_quad),
      .stage_ram_write_lanes_q      (stage_write_lanes),
      .stage_ram_write_code_q       (stage_write_code)
  );

  // RAMS
  // The staged write owns the port in its cycle, and the writer keeps every
  // read out of that cycle.
  logic  [MAX_GROUP-1:0] read_lanes;
  code_t [MAX_GROUP-1:0] lane_read_code;

  assign read_lanes = writer_shadow_read_en ? lane_mask(
      writer_shadow_read_slot.row[LANE_W-1:0], writer_shadow_read_width_log2
  ) : '0;

  for (genvar lane = 0; lane < MAX_GROUP; lane++) begin : g_lane
    sol_ram_1p #(
        .DEPTH(NUM_QUADS),
        .WIDTH(SHADOW_CODE_W)
    ) u_ram (
        .clk(clk),
        .en(stage_write_lanes[lane] || read_lanes[lane]),
        .we(stage_write_lanes[lane]),
        .addr(stage_write_valid ? stage_write_quad : quad_of(writer_shadow_read_slot)),
        .wdata(stage_write_code[lane]),
        .rdata(lane_read_code[lane])
    );
  end

  // READ DATA
  // The RAM word is registered in group order before the decode, so the
  // 207-bit decode has its own cycle.
  logic data_en_q;
  logic decode_en_q;
  logic [LANE_W-1:0] read_lane_base_q;
  logic [MAX_GROUP-1:0] read_group_q;
  logic [MAX_GROUP-1:0] decode_group_q;
  code_t [MAX_GROUP-1:0] read_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_en_q   <= 1'b0;
      decode_en_q <= 1'b0;
    end else begin
      data_en_q   <= writer_shadow_read_en;
      decode_en_q <= data_en_q;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_shadow_read_en) begin
      read_lane_base_q <= writer_shadow_read_slot.row[LANE_W-1:0];
      read_group_q <= group_mask(writer_shadow_read_width_log2);
    end
  end

  always_ff @(posedge clk) begin
    if (data_en_q) begin
      for (int row = 0; row < MAX_GROUP; row++) begin
        read_code_q[row] <= lane_read_code[read_lane_base_q+LANE_W'(row)];
      end
      decode_group_q <= read_group_q;
    end
  end

  // DECODE
  shadow_row_t [MAX_GROUP-1:0] decoded_rows;
  logic [MAX_GROUP-1:0] decoded_single;
  logic [MAX_GROUP-1:0] decoded_double;

  for (genvar row = 0; row < MAX_GROUP; row++) begin : g_dec
    sol_secded_dec #(
        .DATA_W(SHADOW_DATA_W)
    ) u_dec (
        .code        (read_code_q[row]),
        .data        (decoded_rows[row]),
        .single_error(decoded_single[row]),
        .double_error(decoded_double[row])
    );
  end

  always_ff @(posedge clk) begin
    if (decode_en_q) begin
      shadow_writer_rows_q <= decoded_rows;
      shadow_writer_single_error_q <= decoded_single & decode_group_q;
      shadow_writer_double_error_q <= decoded_double & decode_group_q;
    end
  end

endmodule
