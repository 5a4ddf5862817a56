// Controller states and visit modes of the route engine.
package sol_cao_pkg;

  typedef enum logic [5:0] {
    C_IDLE,
    C_START,
    C_DESCEND,
    C_DESCEND_WAIT,
    C_DECIDE,
    C_HCN_READ,
    C_HCN_WAIT,
    C_WT_READ,
    C_WT_WAIT,
    C_SIDE,
    C_EDGE_CHECK,
    C_EDGE_WAIT,
    C_RIPPLE,
    C_RIPPLE_DESCEND,
    C_RIPPLE_WAIT,
    C_LOAD,
    C_CHECK,
    C_COMMIT,
    C_MOVE,
    C_FINAL,
    C_SINGLE,
    C_DRAIN,
    C_POOL,
    C_FINISH,
    C_WALK_ROUTE,
    C_WALK_ROUTE_WAIT,
    C_WALK_MOVES,
    C_WALK_MOVES_WAIT,
    C_RESTORE,
    C_RESTORE_WAIT,
    C_RESTORE_READ,
    C_RESTORE_READ_WAIT,
    C_HOP
  } cao_state_e;

  typedef enum logic [1:0] {
    KIND_INSERT,
    KIND_DELETE,
    KIND_QUERY
  } kind_e;

  typedef enum logic [1:0] {
    VISIT_NONE,
    VISIT_ANCESTORS,  // insert: above-pool ancestors listed, both sides counted
    VISIT_RIPPLE,     // ancestors of the pool edge short of the hole
    VISIT_RESTORE     // members of the restore chain
  } visit_mode_e;

  // Side counts of LC(q) on either side of the pool
  typedef struct packed {
    logic [sol_pkg::CHAIN_W-1:0] ancestors_above;
    logic [sol_pkg::CHAIN_W-1:0] ancestors_below;
    logic [sol_pkg::CHAIN_W-1:0] chain_above;
    logic [sol_pkg::CHAIN_W-1:0] chain_below;
  } side_counts_t;

  // Decision state of the request under way
  typedef struct packed {
    kind_e                          kind;
    logic                           table_r6;
    sol_pkg::trie_key_t             key;
    sol_pkg::trie_len_t             len;
    sol_pkg::status_e               status;
    logic                           single;        // one operation at a present route
    logic                           forced_above;  // Case I
    logic                           forced_below;  // Case II
    logic                           hole_above;
    logic                           hop;           // the restore hop is under way
    sol_pkg::route_pos_t            route_pos;     // position of a present route
    sol_pkg::route_pos_t            edge_pos;
    sol_pkg::route_pos_t            commit_pos;
    logic [sol_pkg::MOVE_CNT_W-1:0] move_total;
    sol_pkg::chain_len_t            longest;       // longest chain at the start
  } cao_request_t;

endpackage
