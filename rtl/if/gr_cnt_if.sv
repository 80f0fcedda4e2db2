// Rule counter increments, one per lane per cycle

interface gr_cnt_if;
  import gr_pkg::*;

  logic [LANES-1:0]                  inc_valid;
  logic [LANES-1:0][RULE_ID_W-1:0]   inc_id;
  logic [LANES-1:0][15:0]            inc_bytes;

  modport acl(output inc_valid, output inc_id, output inc_bytes);
  modport cnt(input inc_valid, input inc_id, input inc_bytes);
endinterface
