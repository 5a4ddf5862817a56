// RAM with one read port and one write port on one clock.
module sol_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // SAME-ADDRESS BYPASS
  // A read that meets a write to its own address returns the new word from
  // here, so the macro's collision behavior never reaches rd_data.
  logic bypass_hit;

  assign bypass_hit = rd_en && wr_en && (rd_addr == wr_addr);

  // MACRO CHOICE
  // Arrays over 4,096 bits go to the cheapest tiling of the platform's
  // register files when SOL_MACROS is defined. The cost of a macro is its
  // footprint with the 2 um placement halo (0.01 um2).
  localparam int NUM_CANDIDATES = 3;
  localparam int CANDIDATE_DEPTH[NUM_CANDIDATES] = '{128, 64, 32};
  localparam int CANDIDATE_WIDTH[NUM_CANDIDATES] = '{64, 64, 46};
  localparam int CANDIDATE_AREA[NUM_CANDIDATES] = '{46474, 39552, 20966};

  function automatic int tile_area(int tile_depth, int tile_width, int area);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width) * area;
  endfunction

  function automatic int cheapest();
    int best = 0;
    int best_area = tile_area(CANDIDATE_DEPTH[0], CANDIDATE_WIDTH[0], CANDIDATE_AREA[0]);
    for (int candidate = 1; candidate < NUM_CANDIDATES; candidate++) begin
      int area = tile_area(
          CANDIDATE_DEPTH[candidate], CANDIDATE_WIDTH[candidate], CANDIDATE_AREA[candidate]
      );
      if (area < best_area) begin
        best = candidate;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef SOL_MACROS
  localparam int MACRO_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > MACRO_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam int MACRO = cheapest();
  localparam int TILE_DEPTH = CANDIDATE_DEPTH[MACRO];
  localparam int TILE_WIDTH = CANDIDATE_WIDTH[MACRO];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROW_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COL_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= bypass_hit ? wr_data : mem[rd_addr];
      end
    end

  end else begin : g_macro

    logic [COL_TILES*TILE_WIDTH-1:0] wr_data_padded;
    logic [ROW_TILES-1:0][COL_TILES*TILE_WIDTH-1:0] tile_rd_data;
    logic [ROW_SEL_W-1:0] rd_row_sel;
    logic [ROW_SEL_W-1:0] wr_row_sel;
    logic [ROW_SEL_W-1:0] rd_row_sel_q;
    logic rd_en_q;
    logic bypass_hit_q;
    logic [WIDTH-1:0] bypass_data_q;
    logic [WIDTH-1:0] rd_fresh;
    logic [WIDTH-1:0] rd_hold_q;

    assign wr_data_padded = (COL_TILES * TILE_WIDTH)'(wr_data);
    assign rd_row_sel = ROW_SEL_W'(rd_addr >> TILE_ADDR_W);
    assign wr_row_sel = ROW_SEL_W'(wr_addr >> TILE_ADDR_W);

    // TILES
    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic tile_rd_en;
      logic tile_wr_en;

      assign tile_rd_en = rd_en && (ROW_TILES == 1 || rd_row_sel == ROW_SEL_W'(row));
      assign tile_wr_en = wr_en && (ROW_TILES == 1 || wr_row_sel == ROW_SEL_W'(row));

      for (genvar col = 0; col < COL_TILES; col++) begin : g_col
        if (MACRO == 0) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (TILE_ADDR_W'(rd_addr)),
              .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (TILE_ADDR_W'(wr_addr)),
              .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (MACRO == 1) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (TILE_ADDR_W'(rd_addr)),
              .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (TILE_ADDR_W'(wr_addr)),
              .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (TILE_ADDR_W'(rd_addr)),
              .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (TILE_ADDR_W'(wr_addr)),
              .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // READ SIDE
    // The macro drives X after a cycle without a read, so the last word is
    // held here.
    always_ff @(posedge clk) begin
      rd_en_q <= rd_en;
      if (rd_en) begin
        rd_row_sel_q <= rd_row_sel;
        bypass_hit_q <= bypass_hit;
      end
      if (bypass_hit) begin
        bypass_data_q <= wr_data;
      end
      if (rd_en_q) begin
        rd_hold_q <= rd_fresh;
      end
    end

    assign rd_fresh = bypass_hit_q ? bypass_data_q : WIDTH'(tile_rd_data[ROW_TILES > 1 ? rd_row_sel_q : '0]);
    assign rd_data  = rd_en_q ? rd_fresh : rd_hold_q;

  end

endmodule
