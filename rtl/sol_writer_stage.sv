// Encoded shadow words held for one cycle between the writer's commit and the shadow RAMs.
module sol_writer_stage
  import sol_pkg::*;
#(
    parameter  int QUAD_W        = 1,
    parameter  int ROTATE_COPIES = 3,                         // copies of the lane base per lane
    localparam int LANE_SELECTS  = MAX_GROUP * ROTATE_COPIES
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   writer_stage_write_en,
    input  logic        [           QUAD_W-1:0]                    writer_stage_write_quad,
    input  logic        [$clog2(MAX_GROUP)-1:0]                    writer_stage_write_lane_base,
    input  logic        [     LANE_SELECTS-1:0][    MAX_GROUP-1:0] writer_stage_write_rotate,
    input  logic        [                  1:0]                    writer_stage_write_width_log2,
    input  logic        [        MAX_GROUP-1:0]                    writer_stage_write_row_en,
    input  shadow_row_t [        MAX_GROUP-1:0]                    writer_stage_write_rows,
    input  logic        [                  1:0]                    writer_stage_write_flips,
    output logic                                                   stage_ram_write_valid_q,
    output logic        [           QUAD_W-1:0]                    stage_ram_write_quad_q,
    output logic        [        MAX_GROUP-1:0]                    stage_ram_write_lanes_q,
    output logic        [        MAX_GROUP-1:0][SHADOW_CODE_W-1:0] stage_ram_write_code_q
);

  typedef logic [SHADOW_CODE_W-1:0] code_t;

  function automatic logic [MAX_GROUP-1:0] group_mask(logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return 4'b0001;
      2'd1:    return 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  // LANE ORDER AND ENCODE
  // Group row i of a group based at lane b sits in RAM lane b + i. The base
  // comes one-hot, in its own copies for each slice of each lane, so the row
  // select needs no decode and no shared fan-out.
  localparam int SLICE_W = (SHADOW_DATA_W + ROTATE_COPIES - 1) / ROTATE_COPIES;

  shadow_row_t [MAX_GROUP-1:0] lane_rows;
  code_t [MAX_GROUP-1:0] lane_code;
  code_t flip_mask;
  logic [MAX_GROUP-1:0] write_lanes;
  logic [MAX_GROUP-1:0] flip_lanes;

  // A shadow fix leaves its uncorrectable words out of the write.
  assign write_lanes = (group_mask(
      writer_stage_write_width_log2
  ) & writer_stage_write_row_en) << writer_stage_write_lane_base;

  // Injected flips land in the two lowest code bits of the first word
  // written, which is the group's first word unless a shadow fix leaves it
  // out.
  assign flip_mask = SHADOW_CODE_W'({writer_stage_write_flips[1], |writer_stage_write_flips});
  assign flip_lanes = write_lanes & (~write_lanes + 1'b1);

  for (genvar lane = 0; lane < MAX_GROUP; lane++) begin : g_lane
    code_t encoded;

    for (genvar slice = 0; slice < ROTATE_COPIES; slice++) begin : g_slice
      localparam int LSB = slice * SLICE_W;
      localparam int WIDTH = (SHADOW_DATA_W - LSB < SLICE_W) ? SHADOW_DATA_W - LSB : SLICE_W;

      always_comb begin
        lane_rows[lane][LSB+:WIDTH] = '0;
        for (int base = 0; base < MAX_GROUP; base++) begin
          if (writer_stage_write_rotate[lane*ROTATE_COPIES+slice][base]) begin
            lane_rows[lane][LSB+:WIDTH] |=
                writer_stage_write_rows[(lane-base)&(MAX_GROUP-1)][LSB+:WIDTH];
          end
        end
      end
    end

    sol_secded_enc #(
        .DATA_W(SHADOW_DATA_W)
    ) u_enc (
        .data(lane_rows[lane]),
        .code(encoded)
    );

    assign lane_code[lane] = flip_lanes[lane] ? encoded ^ flip_mask : encoded;
  end

  // WRITE STAGE
  logic write_valid_q;
  logic [QUAD_W-1:0] write_quad_q;
  logic [MAX_GROUP-1:0] write_lanes_q;
  code_t [MAX_GROUP-1:0] write_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_lanes_q <= '0;
    end else begin
      write_valid_q <= writer_stage_write_en;
      write_lanes_q <= writer_stage_write_en ? write_lanes : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_stage_write_en) begin
      write_quad_q <= writer_stage_write_quad;
      write_code_q <= lane_code;
    end
  end

  assign stage_ram_write_valid_q = write_valid_q;
  assign stage_ram_write_quad_q  = write_quad_q;
  assign stage_ram_write_lanes_q = write_lanes_q;
  assign stage_ram_write_code_q  = write_code_q;

endmodule
