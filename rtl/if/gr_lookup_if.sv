// Lookup token stream

interface gr_lookup_if;
  import gr_pkg::*;

  logic    valid;
  lookup_t token;

  // Valid and token of the next cycle, for a node read presented one cycle early
  logic    ahead_valid;
  lookup_t ahead_token;

  modport src(output valid, output token, output ahead_valid, output ahead_token);
  modport dst(input valid, input token, input ahead_valid, input ahead_token);
endinterface
