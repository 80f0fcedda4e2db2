// Lookup token stream

interface gr_lookup_if;
  import gr_pkg::*;

  logic    valid;
  lookup_t token;

  modport src(output valid, output token);
  modport dst(input valid, input token);
endinterface
