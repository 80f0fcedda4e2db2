// Lookup token stream

interface gr_lookup_if;
  import gr_pkg::*;

  logic    valid;
  lookup_t token;

  // Valid and token of the next cycle, for a node read presented one cycle early
  logic    ahead_valid;
  lookup_t ahead_token;

  // Node read of the next level, one copy per cluster of its lane copies
  logic    [NODE_READ_COPIES-1:0]              ahead_node_en;
  logic    [NODE_READ_COPIES-1:0][NODE_AW-1:0] ahead_node_addr;

  modport src(
      output valid,
      output token,
      output ahead_valid,
      output ahead_token,
      output ahead_node_en,
      output ahead_node_addr
  );
  modport dst(
      input valid,
      input token,
      input ahead_valid,
      input ahead_token,
      input ahead_node_en,
      input ahead_node_addr
  );
endinterface
