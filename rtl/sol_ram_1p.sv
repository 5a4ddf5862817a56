// One-port RAM, read or write in each cycle.
module sol_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO CHOICE
  // Arrays over 4,096 bits go to the cheapest tiling of the platform's
  // one-port RAMs when SOL_MACROS is defined. The cost of a macro is its
  // footprint with the 2 um placement halo (0.01 um2), so that a few large
  // macros win over many small ones.
  localparam int NUM_CANDIDATES = 9;
  localparam int CANDIDATE_DEPTH[NUM_CANDIDATES] = '{2048, 256, 64, 256, 256, 256, 128, 64, 32};
  localparam int CANDIDATE_WIDTH[NUM_CANDIDATES] = '{39, 256, 256, 128, 64, 34, 64, 28, 46};
  localparam int CANDIDATE_AREA[NUM_CANDIDATES] = '{
      415070,
      327800,
      189230,
      182336,
      95312,
      59478,
      53043,
      18630,
      15322
  };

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

    // The model returns the written word after a write. The macro leaves
    // rdata undefined then, so no user may rely on it.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
        rdata <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    // rdata is defined only in the cycle after a read.
    logic [COL_TILES*TILE_WIDTH-1:0] wdata_padded;
    logic [ROW_TILES-1:0][COL_TILES*TILE_WIDTH-1:0] tile_rdata;
    logic [(1<<ROW_SEL_W)-1:0][COL_TILES*TILE_WIDTH-1:0] slot_rdata;  // zero past the last tile
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] row_sel_q;

    assign wdata_padded = (COL_TILES * TILE_WIDTH)'(wdata);
    assign row_sel = ROW_SEL_W'(addr >> TILE_ADDR_W);

    // TILES
    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic tile_en;

      assign tile_en = en && (ROW_TILES == 1 || row_sel == ROW_SEL_W'(row));

      for (genvar col = 0; col < COL_TILES; col++) begin : g_col
        if (MACRO == 0) begin : g_ram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 1) begin : g_ram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 2) begin : g_ram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 3) begin : g_ram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 4) begin : g_ram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 5) begin : g_ram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 6) begin : g_ram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 7) begin : g_ram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_ram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // READ SIDE
    always_ff @(posedge clk) begin
      if (en) begin
        row_sel_q <= row_sel;
      end
    end

    // The read mux spans every value of row_sel_q, so an address past the
    // last tile reads zero rather than past the end of the tile array.
    assign slot_rdata = $bits(slot_rdata)'(tile_rdata);
    assign rdata = WIDTH'(slot_rdata[row_sel_q]);

  end

endmodule
