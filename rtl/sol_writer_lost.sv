// Lost marks of every row, set by finds of uncorrectable shadow words and cleared by good writes.
module sol_writer_lost
  import sol_pkg::*;
#(
    localparam int NUM_QUADS = NUM_ROWS / MAX_GROUP,
    localparam int QUAD_W    = (NUM_QUADS > 1) ? $clog2(NUM_QUADS) : 1
) (
    input  logic                      clk,
    input  bank_map_t                 writer_lost_map,
    input  logic                      writer_lost_init_en,      // initialization sweep
    input  logic      [   QUAD_W-1:0] writer_lost_init_quad,
    input  logic                      writer_lost_read_en,      // decode stage
    input  slot_t                     writer_lost_read_slot,
    input  logic                      writer_lost_find_en,      // commit stage
    input  slot_t                     writer_lost_find_slot,
    input  logic      [MAX_GROUP-1:0] writer_lost_find_rows,    // uncorrectable, group order
    input  logic                      writer_lost_clear_en,
    input  slot_t                     writer_lost_clear_slot,
    input  logic      [MAX_GROUP-1:0] writer_lost_clear_lanes,  // shadow words written, lane order
    output logic                      lost_writer_count,
    output slot_t                     lost_writer_count_slot
);

  localparam int LANE_W = $clog2(MAX_GROUP);

  function automatic logic [QUAD_W-1:0] quad_of(slot_t slot);
    return QUAD_W'({slot.bank, slot.row[ROW_IDX_W-1:LANE_W]});
  endfunction

  function automatic logic [MAX_GROUP-1:0] lowest(logic [MAX_GROUP-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  // Lanes of the entry that holds a lane, for entries of 2^width_log2 rows
  function automatic logic [MAX_GROUP-1:0] entry_lanes(logic [1:0] width_log2,
                                                       logic [MAX_GROUP-1:0] lane);
    logic [MAX_GROUP-1:0] lanes;
    case (width_log2)
      2'd0:    lanes = lane;
      2'd1:    lanes = {{2{|lane[3:2]}}, {2{|lane[1:0]}}};
      default: lanes = '1;
    endcase
    return lanes;
  endfunction

  // ENTRY WIDTH
  // Rows per entry of the source bank's table, one for a bank in no table,
  // taken with the marks in the decode stage.
  logic read_assigned;
  table_e read_table;
  logic [1:0] entry_width_log2_q;

  assign read_assigned = writer_lost_map[writer_lost_read_slot.bank].assigned;
  assign read_table = writer_lost_map[writer_lost_read_slot.bank].table_id;

  always_ff @(posedge clk) begin
    if (writer_lost_read_en) begin
      entry_width_log2_q <= read_assigned ? table_width_log2(read_table) : 2'd0;
    end
  end

  // ENTRY SEARCH
  // The first entry of the group with an uncorrectable row not marked yet
  // takes the marks of all its uncorrectable rows. Groups and entries are
  // both aligned, so entries are blocks of quad lanes.
  logic [MAX_GROUP-1:0] marked;  // source quad before this find, lane order
  logic [MAX_GROUP-1:0] found_lanes;
  logic [MAX_GROUP-1:0] unmarked_lanes;
  logic [MAX_GROUP-1:0] mark_lanes;
  logic [MAX_GROUP-1:0] count_lane;

  assign found_lanes = writer_lost_find_en ?
      writer_lost_find_rows << writer_lost_find_slot.row[LANE_W-1:0] : '0;
  assign unmarked_lanes = found_lanes & ~marked;
  assign mark_lanes = found_lanes & entry_lanes(entry_width_log2_q, lowest(unmarked_lanes));
  assign count_lane = lowest(mark_lanes);

  always_comb begin
    lost_writer_count_slot = writer_lost_find_slot;
    lost_writer_count_slot.row[LANE_W-1:0] = '0;
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      if (count_lane[lane]) lost_writer_count_slot.row[LANE_W-1:0] = LANE_W'(lane);
    end
  end

  assign lost_writer_count = unmarked_lanes != '0;

  // MARK RAMS
  // One RAM per lane, so that a find and a clear write only their own rows
  // with no read of the others. A shadow fix can do both in one quad. The
  // decode stage reads the marks of its source quad, and the wrapper's
  // bypass hands it a mark that the commit writes in the same cycle.
  logic [MAX_GROUP-1:0] write_lanes;
  logic [MAX_GROUP-1:0] write_marks;
  logic [QUAD_W-1:0] write_quad;

  always_comb begin
    if (writer_lost_init_en) begin
      write_lanes = '1;
      write_marks = '0;
      write_quad  = writer_lost_init_quad;
    end else begin
      write_lanes = mark_lanes | (writer_lost_clear_en ? writer_lost_clear_lanes : '0);
      write_marks = mark_lanes;
      write_quad = writer_lost_find_en ? quad_of(writer_lost_find_slot) :
          quad_of(writer_lost_clear_slot);
    end
  end

  for (genvar lane = 0; lane < MAX_GROUP; lane++) begin : g_lane
    sol_ram_1r1w #(
        .DEPTH(NUM_QUADS),
        .WIDTH(1)
    ) u_ram (
        .clk    (clk),
        .rd_en  (writer_lost_read_en),
        .rd_addr(quad_of(writer_lost_read_slot)),
        .rd_data(marked[lane]),
        .wr_en  (write_lanes[lane]),
        .wr_addr(write_quad),
        .wr_data(write_marks[lane])
    );
  end

endmodule
