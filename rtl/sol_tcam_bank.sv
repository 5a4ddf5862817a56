// Ternary bank in X/Y encoding with clock-gated row storage and a scrub read port.
module sol_tcam_bank #(
    parameter int BANK_ROWS = sol_pkg::BANK_ROWS,
    parameter int ROW_W = sol_pkg::ROW_W
) (
    input  logic                                 clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples rst_n in its disable iff clauses.
    input  logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  sol_pkg::bank_key_t                   keybld_bank_key_q5,
    output logic                 [BANK_ROWS-1:0] bank_prio_match_q6,
    input  sol_pkg::bank_write_t                 writer_bank_write,
    input  logic                                 scrub_bank_read_en,
    input  sol_pkg::row_idx_t                    scrub_bank_read_row,
    output sol_pkg::bank_read_t                  bank_scrub_read_data
);
  localparam int LANES = sol_pkg::MAX_GROUP;
  localparam int LANE_W = $clog2(LANES);
  localparam int QUADS = BANK_ROWS / LANES;
  localparam int QUAD_IDX_W = sol_pkg::ROW_IDX_W - LANE_W;
  localparam int READ_SEL_W = $clog2(BANK_ROWS);

  if (ROW_W != sol_pkg::ROW_W) begin : gen_row_width_check
    $error("ROW_W must equal the package row width");
  end
  if (BANK_ROWS % LANES != 0 || BANK_ROWS > 2 ** sol_pkg::ROW_IDX_W) begin : gen_rows_check
    $error("BANK_ROWS must be a multiple of 4 and fit the row index");
  end

  // WRITE LANES
  logic [LANE_W-1:0] group_mask;
  logic [LANES-1:0][ROW_W-1:0] lane_x;
  logic [LANES-1:0][ROW_W-1:0] lane_y;
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] entry_parity;
  logic [LANES-1:0] lane_parity;
  logic [LANES-1:0] lane_write;
  logic [QUADS-1:0] quad_write;

  always_comb begin
    case (writer_bank_write.width_log2)
      2'd0: group_mask = 2'b00;
      2'd1: group_mask = 2'b01;
      default: group_mask = 2'b11;
    endcase
  end

  // The parity trees read the writer's registers, ahead of the lane muxes,
  // because the width select fans out to every lane bit. A planted error
  // inverts entry row 0 only, which is the first row of every width.
  for (genvar entry_row = 0; entry_row < LANES; entry_row++) begin : gen_entry_parity
    logic parity_flip;

    assign parity_flip = (entry_row == 0) && writer_bank_write.parity_invert;
    assign entry_parity[entry_row] = (^{writer_bank_write.x[entry_row],
        writer_bank_write.y[entry_row], writer_bank_write.valid[entry_row]})
        ^ parity_flip;
  end

  // Row r of a group takes entry row (r % 4) masked to the group width, so
  // each lane has one small mux shared by all of its rows.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic [LANE_W-1:0] source;

    assign source = LANE_W'(lane) & group_mask;
    assign lane_x[lane] = writer_bank_write.x[source];
    assign lane_y[lane] = writer_bank_write.y[source];
    assign lane_valid[lane] = writer_bank_write.valid[source];
    assign lane_parity[lane] = entry_parity[source];
    assign lane_write[lane] = (LANE_W'(lane) & ~group_mask)
        == (writer_bank_write.slot.row[LANE_W-1:0] & ~group_mask);
  end

  for (genvar quad = 0; quad < QUADS; quad++) begin : gen_quad
    assign quad_write[quad] = writer_bank_write.en
        && (writer_bank_write.slot.row[sol_pkg::ROW_IDX_W-1:LANE_W] == QUAD_IDX_W'(quad));
  end

  // ROW STORAGE AND SEARCH
  logic [BANK_ROWS-1:0][ROW_W-1:0] row_x;
  logic [BANK_ROWS-1:0][ROW_W-1:0] row_y;
  logic [BANK_ROWS-1:0] row_valid;
  logic [BANK_ROWS-1:0] row_parity;
  logic [BANK_ROWS-1:0] row_match;

  // The row flops take the writer's register outputs directly. The gated
  // clock reaches them through continuous assignments only, so in simulation
  // they sample before the nonblocking updates of the same edge.
  for (genvar row = 0; row < BANK_ROWS; row++) begin : gen_row
    localparam int LANE = row % LANES;
    logic row_write;
    logic row_clk;
    logic valid_q;
    logic parity_q;
    logic [ROW_W-1:0] x_q;
    logic [ROW_W-1:0] y_q;
    logic [ROW_W-1:0] mismatch;

    assign row_write = quad_write[row/LANES] && lane_write[LANE];

    sol_clock_gate u_clock_gate (
        .clk    (clk),
        .en     (row_write),
        .test_en(1'b0),
        .gclk   (row_clk)
    );

    always_ff @(posedge row_clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= lane_valid[LANE];
      end
    end

    always_ff @(posedge row_clk) begin
      x_q <= lane_x[LANE];
      y_q <= lane_y[LANE];
      parity_q <= lane_parity[LANE];
    end

    assign mismatch = (x_q & ~keybld_bank_key_q5.lane[LANE]) | (y_q & keybld_bank_key_q5.lane[LANE]);
    assign row_match[row] = valid_q && !(|mismatch);

    assign row_x[row] = x_q;
    assign row_y[row] = y_q;
    assign row_valid[row] = valid_q;
    assign row_parity[row] = parity_q;
  end

  // MATCH REGISTER
  // Load only while the key enable is high or was high a cycle ago, because
  // a bank left out of a lookup would only reload zeros.
  logic search_en_q6;
  logic match_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_en_q6 <= 1'b0;
    end else begin
      search_en_q6 <= keybld_bank_key_q5.en;
    end
  end

  assign match_load = keybld_bank_key_q5.en || search_en_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_prio_match_q6 <= '0;
    end else if (match_load) begin
      bank_prio_match_q6 <= keybld_bank_key_q5.en ? row_match : '0;
    end
  end

  // SCRUB READ
  logic [READ_SEL_W-1:0] read_select;
  logic read_valid_q;
  logic read_row_valid_q;
  logic read_parity_q;
  logic [ROW_W-1:0] read_x_q;
  logic [ROW_W-1:0] read_y_q;

  assign read_select = scrub_bank_read_row[READ_SEL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= scrub_bank_read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_bank_read_en) begin
      read_row_valid_q <= row_valid[read_select];
      read_x_q <= row_x[read_select];
      read_y_q <= row_y[read_select];
      read_parity_q <= row_parity[read_select];
    end
  end

  assign bank_scrub_read_data.valid = read_valid_q;
  assign bank_scrub_read_data.row_valid = read_row_valid_q;
  assign bank_scrub_read_data.x = read_x_q;
  assign bank_scrub_read_data.y = read_y_q;
  assign bank_scrub_read_data.parity = read_parity_q;

endmodule
