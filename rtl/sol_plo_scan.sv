// Rule map scan for the renumber after a bank move and for a table drop.
module sol_plo_scan
  import sol_pkg::*;
#(
    parameter int POSITION_W = 12
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       plo_scan_start,
    input  renumber_t                                  plo_scan_renumber,
    input  logic      [           1:0][POSITION_W-1:0] plo_scan_from,
    output logic                                       scan_plo_busy,
    output logic                                       scan_map_probe_en,
    output logic      [ RULE_ID_W-1:0]                 scan_map_probe_id,
    input  logic                                       map_scan_live,
    output logic                                       scan_map_read_en,
    output logic      [ RULE_ID_W-1:0]                 scan_map_id,
    input  logic                                       map_scan_table_a6,
    input  logic      [   CLASS_W-1:0]                 map_scan_class,
    input  logic      [POSITION_W-1:0]                 map_scan_position,
    output logic                                       scan_map_write_en,
    output logic                                       scan_map_write_table_a6,
    output logic      [   CLASS_W-1:0]                 scan_map_write_class,
    output logic      [POSITION_W-1:0]                 scan_map_write_position,
    output logic                                       scan_map_kill
);

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [RULE_ID_W-1:0] rule_id_t;

  function automatic position_t bank_entries(logic table_a6);
    return position_t'(BANK_ROWS >> table_width_log2(table_a6 ? TBL_A6 : TBL_A4));
  endfunction

  // RUN STATE
  logic            busy_q;
  logic      [1:0] tables_q;
  logic      [1:0] grow_q;
  logic      [1:0] drop_q;
  position_t [1:0] from_q;
  rule_id_t        next_id_q;
  logic            ids_left_q;
  logic            probe_valid_q;  // map_scan_live holds the live bit of probe_id_q
  rule_id_t        probe_id_q;
  logic            word_valid_q;  // the map word of probe_id_q is on the RAM outputs
  logic            probe_done;
  logic            probe_next;
  logic            finish;
  position_t       step;

  assign probe_done = probe_valid_q && (!map_scan_live || word_valid_q);
  assign probe_next = busy_q && ids_left_q && (!probe_valid_q || probe_done);
  assign finish = busy_q && !ids_left_q && (!probe_valid_q || probe_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      tables_q   <= '0;
      grow_q     <= '0;
      drop_q     <= '0;
      next_id_q  <= '0;
      ids_left_q <= 1'b0;
    end else if (plo_scan_start) begin
      busy_q     <= 1'b1;
      tables_q   <= plo_scan_renumber.en;
      grow_q     <= plo_scan_renumber.grow;
      drop_q     <= plo_scan_renumber.drop;
      next_id_q  <= '0;
      ids_left_q <= (plo_scan_renumber.en | plo_scan_renumber.drop) != '0;
    end else begin
      if (finish) begin
        busy_q <= 1'b0;
      end
      if (probe_next) begin
        next_id_q  <= next_id_q + 1'b1;
        ids_left_q <= next_id_q != '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plo_scan_start) begin
      from_q <= plo_scan_from;
    end
  end

  assign scan_plo_busy = busy_q;

  // LIVE BIT PROBE
  // One id per cycle. A live id stops the probe for its read and write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_valid_q <= 1'b0;
    end else if (plo_scan_start) begin
      probe_valid_q <= 1'b0;
    end else begin
      probe_valid_q <= probe_next;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_next) begin
      probe_id_q <= next_id_q;
    end
  end

  assign scan_map_probe_en = probe_next;
  assign scan_map_probe_id = next_id_q;

  // READ AND WRITE BACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= scan_map_read_en;
    end
  end

  assign scan_map_read_en = probe_valid_q && map_scan_live && !word_valid_q;
  assign scan_map_id = probe_id_q;

  assign scan_map_write_en = word_valid_q && tables_q[map_scan_table_a6]
      && map_scan_position >= from_q[map_scan_table_a6];
  assign scan_map_write_table_a6 = map_scan_table_a6;
  assign scan_map_write_class = map_scan_class;
  assign step = bank_entries(map_scan_table_a6);
  assign scan_map_write_position = grow_q[map_scan_table_a6] ? map_scan_position + step
                                                              : map_scan_position - step;

  // DROP
  assign scan_map_kill = word_valid_q && drop_q[map_scan_table_a6];

endmodule
