// Lookup keys from intake to the ACL classifier

interface gr_acl_key_if;
  import gr_pkg::*;

  logic [LANES-1:0] valid;
  key_t [LANES-1:0] key;

  modport lkfe(output valid, output key);
  modport acl(input valid, input key);
endinterface
