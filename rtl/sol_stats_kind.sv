// Counters of one kind: two RAM copies, the zero flags and the update pipe.
module sol_stats_kind
  import sol_pkg::*;
#(
    parameter  int KIND    = CNT_KIND_ROUTE,
    parameter  int NUM_IDS = NUM_COUNTERS,
    parameter  int PKT_W   = CNT_PKT_W,
    parameter  int BYTE_W  = CNT_BYTE_W,
    localparam int INDEX_W = $clog2(NUM_IDS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 update_valid,
    input  logic [  INDEX_W-1:0] update_index,
    input  logic [PKT_LEN_W-1:0] update_len,
    input  logic                 host_valid,       // the host request enters beside this update
    input  logic [  INDEX_W-1:0] host_index,
    input  logic                 host_clear,
    input  logic                 host_clear_kind,
    output logic                 host_done,
    output logic                 host_error,
    output logic [    PKT_W-1:0] host_pkts,
    output logic [   BYTE_W-1:0] host_bytes,
    input  stats_inject_t        inject,
    output logic                 inject_used,
    output logic                 uncorrectable,
    output logic [  INDEX_W-1:0] err_index
);

  localparam int DATA_W = BYTE_W + PKT_W;
  localparam int CODE_W = DATA_W + $clog2(DATA_W + $clog2(DATA_W + 1) + 1) + 1;
  localparam int NUM_COPIES = 2;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic [BYTE_W-1:0] bytes;
    logic [PKT_W-1:0]  pkts;
  } count_t;

  // READ STAGE
  // The walk takes the cycles without an update or a host read of the kind.
  index_t walk_index_q;
  logic   walk_valid;
  logic   read_valid;
  index_t read_index;
  logic   read_near;  // the entry one stage ahead has this index
  logic   read_far;  // the entry two stages ahead has this index
  logic   host_same;
  logic   host_near;
  logic   host_far;
  logic   kill_read;
  logic   kill_decode;
  logic   kill_add;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q <= '0;
    end else if (walk_valid) begin
      walk_index_q <= walk_index_q + index_t'(1);
    end
  end

  // Decode, add and write stage registers
  logic   decode_valid_q;
  index_t decode_index_q;
  logic   decode_killed_q;
  logic   add_valid_q;
  index_t add_index_q;
  logic   add_killed_q;
  logic   write_valid_q;
  index_t write_index_q;
  logic   write_killed_q;

  assign walk_valid = !update_valid && !host_valid;
  assign read_valid = update_valid || walk_valid;
  assign read_index = update_valid ? update_index : walk_index_q;
  assign read_near = decode_valid_q && read_index == decode_index_q;
  assign read_far = add_valid_q && read_index == add_index_q;

  assign host_same = update_valid && host_index == update_index;
  assign host_near = decode_valid_q && host_index == decode_index_q;
  assign host_far = add_valid_q && host_index == add_index_q;

  // A clear takes the older entries of its counter out at once: they write
  // zero, and newer entries no longer take their sums.
  assign kill_read = host_valid && (host_clear_kind || (host_clear && host_same)) && read_valid;
  assign kill_decode = host_valid && (host_clear_kind || (host_clear && host_near));
  assign kill_add = host_valid && (host_clear_kind || (host_clear && host_far));

  // RAM COPIES
  // Copy 1 serves the update. Copy 2 serves the host read when one enters,
  // and the update otherwise or when both have the same index.
  logic   [NUM_COPIES-1:0]             ram_wr_en;
  index_t [NUM_COPIES-1:0]             ram_rd_addr;
  logic   [NUM_COPIES-1:0][CODE_W-1:0] ram_rd_data;
  logic   [NUM_COPIES-1:0][CODE_W-1:0] ram_wr_data;

  assign ram_rd_addr[0] = read_index;
  assign ram_rd_addr[1] = host_valid ? host_index : read_index;
  assign ram_wr_en = {NUM_COPIES{write_valid_q}};

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
    sol_ram_1r1w #(
        .DEPTH(NUM_IDS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(ram_rd_addr[copy]),
        .rd_data(ram_rd_data[copy]),
        .wr_en  (ram_wr_en[copy]),
        .wr_addr(write_index_q),
        .wr_data(ram_wr_data[copy])
    );
  end

  // DECODE STAGE
  logic                         decode_packet_q;
  logic   [    PKT_LEN_W-1:0]   decode_len_q;
  logic                         decode_second_q;  // copy 2 was read for the update
  logic                         decode_near_q;
  logic                         decode_near_dead_q;
  logic                         decode_far_q;
  logic                         decode_far_dead_q;
  logic                         host_decode_valid_q;
  index_t                       host_decode_index_q;
  logic                         host_decode_clear_q;
  logic                         host_decode_clear_kind_q;
  logic                         host_decode_same_q;
  logic                         host_decode_near_q;
  logic                         host_decode_near_dead_q;
  logic                         host_decode_far_q;
  logic                         host_decode_far_dead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
      host_decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= read_valid;
      host_decode_valid_q <= host_valid;
    end
  end

  // The kill flags seen here are those of clears before this entry; a clear
  // in the entry's own cycle is ordered after it.
  always_ff @(posedge clk) begin
    decode_index_q <= read_index;
    decode_killed_q <= kill_read;
    decode_packet_q <= update_valid;
    decode_len_q <= update_valid ? update_len : '0;
    decode_second_q <= !host_valid || host_same;
    decode_near_q <= read_near;
    decode_near_dead_q <= decode_killed_q;
    decode_far_q <= read_far;
    decode_far_dead_q <= add_killed_q;
    host_decode_index_q <= host_index;
    host_decode_clear_q <= host_clear && !host_clear_kind;
    host_decode_clear_kind_q <= host_clear_kind;
    host_decode_same_q <= host_same;
    host_decode_near_q <= host_near;
    host_decode_near_dead_q <= decode_killed_q;
    host_decode_far_q <= host_far;
    host_decode_far_dead_q <= add_killed_q;
  end

  count_t [NUM_COPIES-1:0] copy_count;
  logic   [NUM_COPIES-1:0] copy_single;
  logic   [NUM_COPIES-1:0] copy_bad;

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_decode
    sol_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code        (ram_rd_data[copy]),
        .data        (copy_count[copy]),
        .single_error(copy_single[copy]),
        .double_error(copy_bad[copy])
    );
  end

  // Zero flags
  logic [NUM_IDS-1:0] zero_q;
  logic               update_zero;
  logic               host_zero;

  assign update_zero = zero_q[decode_index_q];
  assign host_zero   = zero_q[host_decode_index_q];

  // Base select of the update, one-hot or none for zero
  logic update_take_near;
  logic update_take_far;
  logic update_from_ram;
  logic update_take_first;
  logic update_take_second;
  logic update_failed;

  assign update_take_near = decode_near_q && !decode_near_dead_q;
  assign update_take_far = !decode_near_q && decode_far_q && !decode_far_dead_q;
  assign update_from_ram = !decode_near_q && !decode_far_q && !update_zero;
  assign update_take_first = update_from_ram && !copy_bad[0];
  assign update_take_second = update_from_ram && copy_bad[0] && decode_second_q && !copy_bad[1];
  assign update_failed = update_from_ram && copy_bad[0] && (!decode_second_q || copy_bad[1]);

  // Base select of the host read. Its value comes from copy 2 only when no
  // older update of the counter is in flight and the flag is clear.
  logic host_take_near;
  logic host_take_far;
  logic host_from_ram;
  logic host_take_second;
  logic host_abort;

  assign host_take_near = !host_decode_clear_kind_q && host_decode_near_q && !host_decode_near_dead_q;
  assign host_take_far = !host_decode_clear_kind_q && !host_decode_near_q && host_decode_far_q
      && !host_decode_far_dead_q;
  assign host_from_ram = !host_decode_clear_kind_q && !host_decode_same_q && !host_decode_near_q
      && !host_decode_far_q && !host_zero;
  assign host_take_second = host_from_ram && !copy_bad[1];
  assign host_abort = host_from_ram && copy_bad[1];

  // A clear sets its flags one cycle after it entered, so the entries of
  // the clear's own cycle, which are older, still read the flag without it.
  // A read with clear whose copy turns out uncorrectable sets nothing.
  logic [NUM_IDS-1:0] zero_set;
  logic [NUM_IDS-1:0] zero_reset;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_zero
    assign zero_set[id] = host_decode_valid_q && (host_decode_clear_kind_q ||
        (host_decode_clear_q && host_decode_index_q == index_t'(id) && !host_abort));
    assign zero_reset[id] = write_valid_q && write_index_q == index_t'(id);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= '1;
    end else begin
      zero_q <= zero_set | (zero_q & ~zero_reset);
    end
  end

  // ADD STAGE
  logic                add_packet_q;
  logic [PKT_LEN_W-1:0] add_len_q;
  logic                add_take_near_q;
  logic                add_take_far_q;
  logic                add_take_first_q;
  logic                add_take_second_q;
  logic                add_failed_q;
  count_t [NUM_COPIES-1:0] add_copy_q;
  logic                host_add_valid_q;
  logic                host_add_same_q;
  logic                host_add_take_near_q;
  logic                host_add_take_far_q;
  logic                host_add_take_second_q;
  logic                host_add_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      host_add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= decode_valid_q;
      host_add_valid_q <= host_decode_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    add_index_q <= decode_index_q;
    add_killed_q <= decode_killed_q || kill_decode;
    add_packet_q <= decode_packet_q;
    add_len_q <= decode_len_q;
    add_take_near_q <= update_take_near;
    add_take_far_q <= update_take_far;
    add_take_first_q <= update_take_first;
    add_take_second_q <= update_take_second;
    add_failed_q <= update_failed;
    add_copy_q <= copy_count;
    host_add_same_q <= host_decode_same_q && !host_decode_clear_kind_q;
    host_add_take_near_q <= host_take_near;
    host_add_take_far_q <= host_take_far;
    host_add_take_second_q <= host_take_second;
    host_add_error_q <= host_abort;
  end

  // The sum of the entry one stage ahead comes back from the write stage,
  // the one before it from the register behind.
  count_t write_sum_q;
  count_t past_sum_q;
  count_t update_base;
  count_t update_sum;
  count_t host_base;

  assign update_base = ({DATA_W{add_take_near_q}} & write_sum_q)
      | ({DATA_W{add_take_far_q}} & past_sum_q)
      | ({DATA_W{add_take_first_q}} & add_copy_q[0])
      | ({DATA_W{add_take_second_q}} & add_copy_q[1]);

  assign update_sum.pkts = update_base.pkts + PKT_W'(add_packet_q);
  assign update_sum.bytes = update_base.bytes + BYTE_W'(add_len_q);

  assign host_base = ({DATA_W{host_add_take_near_q}} & write_sum_q)
      | ({DATA_W{host_add_take_far_q}} & past_sum_q)
      | ({DATA_W{host_add_take_second_q}} & add_copy_q[1]);

  // WRITE STAGE
  logic   write_failed_q;
  logic   host_write_valid_q;
  logic   host_write_same_q;
  logic   host_write_error_q;
  count_t host_write_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_failed_q <= 1'b0;
      host_write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= add_valid_q;
      write_failed_q <= add_valid_q && add_failed_q;
      host_write_valid_q <= host_add_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    write_index_q <= add_index_q;
    write_killed_q <= add_killed_q || kill_add;
    write_sum_q <= update_sum;
    past_sum_q <= write_sum_q;
    host_write_same_q <= host_add_same_q;
    host_write_error_q <= host_add_error_q;
    host_write_base_q <= host_base;
  end

  // Encode and inject
  count_t              write_count;
  logic   [CODE_W-1:0] write_code;
  logic   [CODE_W-1:0] flip_mask;
  logic                inject_hit;

  assign write_count = write_killed_q ? '0 : write_sum_q;

  sol_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(write_count),
      .code(write_code)
  );

  assign inject_hit = write_valid_q && inject.flips != 2'd0 && inject.kind == 1'(KIND)
      && inject.id[INDEX_W-1:0] == write_index_q;

  // Injection inverts code bit 0, or bits 0 and 1
  always_comb begin
    flip_mask = '0;
    flip_mask[0] = 1'b1;
    flip_mask[1] = inject.flips[1];
  end

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_write
    assign ram_wr_data[copy] = write_code ^ (inject_hit && inject.copies[copy] ? flip_mask : '0);
  end

  assign inject_used = inject_hit;
  assign uncorrectable = write_failed_q;
  assign err_index = write_index_q;

  // HOST RESPONSE
  // A host read entered beside an update of its counter sees that update's
  // sum, which is in the write stage now.
  count_t host_count;

  assign host_count = host_write_error_q ? '0 : host_write_same_q ? write_sum_q : host_write_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done <= 1'b0;
    end else begin
      host_done <= host_write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_write_valid_q) begin
      host_error <= host_write_error_q;
      host_pkts <= host_count.pkts;
      host_bytes <= host_count.bytes;
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{copy_single, inject.id};

endmodule
