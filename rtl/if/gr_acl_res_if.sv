// ACL result per lane, aligned with the token at resolve

interface gr_acl_res_if;
  import gr_pkg::*;

  acl_res_t [LANES-1:0] res;

  modport acl(output res);
  modport nhop(input res);
endinterface
