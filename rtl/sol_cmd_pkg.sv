// Command fields, MALFORMED reasons and the decoded command of the command unit.
package sol_cmd_pkg;

  import sol_pkg::*;

  localparam int REASON_W = 5;
  localparam int NUM_REASONS = 16;

  // MALFORMED reason codes
  localparam logic [REASON_W-1:0] RSN_NONE = '0;
  localparam int RSN_OPCODE = 1;
  localparam int RSN_BEATS = 2;
  localparam int RSN_TABLE_KIND = 3;
  localparam int RSN_PREFIX_LEN = 4;
  localparam int RSN_PREFIX_BITS = 5;
  localparam int RSN_DONT_CARE = 6;
  localparam int RSN_CLASS = 7;
  localparam int RSN_SLOT = 8;
  localparam int RSN_DEST = 9;
  localparam int RSN_MODE = 10;
  localparam int RSN_OWNER = 11;
  localparam int RSN_BANK_BUSY = 12;
  localparam int RSN_TABLE_BANKS = 13;  // 15 and 16 are reserved

  // SHADOW_ERROR detail bits next to the source slot
  localparam int DETAIL_FREEZES = 16;  // this command froze its table
  localparam int DETAIL_FROZEN = 17;  // refused, the table is frozen

  // Beat 0 fields
  typedef struct packed {
    opcode_e              opcode;
    logic [TAG_W-1:0]     tag;
    table_e               table_id;
    logic [3:0]           bank;
    logic [7:0]           row;
    logic [RULE_ID_W-1:0] rule_id;
    logic [VRF_W-1:0]     vrf;
    logic                 flag;        // SLOT_WRITE valid, HIT_QUERY clear
    ad_t                  ad;
    logic [2:0]           dest;
    logic [3:0]           rank;
    logic                 managed;
    logic [7:0]           prefix_len;  // also the ACL class
  } cmd_fields_t;

  // Decoded command, held from its format checks to its completion
  typedef struct packed {
    cmd_fields_t                     fields;
    logic [1:0]                      width_log2;
    logic                            op_route;
    logic                            op_slot;          // SLOT_WRITE and HIT_QUERY
    logic                            query_outside;    // raw HIT_QUERY slot out of range
    logic                            prefix_len_over;
    logic [V6_ADDR_W-1:0]            route_address;    // left aligned
    logic [MAX_GROUP-1:0][ROW_W-1:0] row_x;
    logic [MAX_GROUP-1:0][ROW_W-1:0] row_y;
    logic [REASON_W-1:0]             format_reason;
    logic                            prefix_bits_set;
  } cmd_decoded_t;

  function automatic logic [REASON_W-1:0] lowest_reason(logic [NUM_REASONS:1] fail);
    lowest_reason = RSN_NONE;
    for (int reason = NUM_REASONS; reason >= 1; reason--) begin
      if (fail[reason]) begin
        lowest_reason = REASON_W'(reason);
      end
    end
  endfunction

endpackage
