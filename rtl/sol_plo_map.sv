// Rule map of the ACL engine, with live bits in flops and placements in a RAM.
module sol_plo_map
  import sol_pkg::*;
#(
    parameter int POSITION_W = 12
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  plo_map_probe_en,
    input  logic [ RULE_ID_W-1:0] plo_map_probe_id,
    output logic                  map_plo_live,
    input  logic                  plo_map_read_en,
    input  logic [ RULE_ID_W-1:0] plo_map_read_id,
    output logic                  map_plo_table_a6,
    output logic [   CLASS_W-1:0] map_plo_class,
    output logic [POSITION_W-1:0] map_plo_position,
    input  logic                  plo_map_write_en,
    input  logic [ RULE_ID_W-1:0] plo_map_write_id,
    input  logic                  plo_map_write_table_a6,
    input  logic [   CLASS_W-1:0] plo_map_write_class,
    input  logic [POSITION_W-1:0] plo_map_write_position,
    input  logic                  plo_map_live_en,
    input  logic [ RULE_ID_W-1:0] plo_map_live_id,
    input  logic                  plo_map_live_value
);

  localparam int NUM_RULES = 1 << RULE_ID_W;

  typedef struct packed {
    logic                  table_a6;
    logic [CLASS_W-1:0]    acl_class;
    logic [POSITION_W-1:0] position;
  } rule_place_t;

  // LIVE BITS
  logic [NUM_RULES-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (plo_map_live_en) begin
      live_q[plo_map_live_id] <= plo_map_live_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_plo_live <= 1'b0;
    end else if (plo_map_probe_en) begin
      map_plo_live <= live_q[plo_map_probe_id];
    end
  end

  // PLACE RAM
  // Words of dead ids are never read, so the RAM needs no clear. A write
  // wins over a read, and the engine never asks for both in one cycle.
  rule_place_t write_place;
  rule_place_t read_place;

  assign write_place.table_a6  = plo_map_write_table_a6;
  assign write_place.acl_class = plo_map_write_class;
  assign write_place.position  = plo_map_write_position;

  sol_ram_1p #(
      .DEPTH(NUM_RULES),
      .WIDTH($bits(rule_place_t))
  ) u_place_ram (
      .clk  (clk),
      .en   (plo_map_read_en || plo_map_write_en),
      .we   (plo_map_write_en),
      .addr (plo_map_write_en ? plo_map_write_id : plo_map_read_id),
      .wdata(write_place),
      .rdata(read_place)
  );

  assign map_plo_table_a6 = read_place.table_a6;
  assign map_plo_class = read_place.acl_class;
  assign map_plo_position = read_place.position;

endmodule
