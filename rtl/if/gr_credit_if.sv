// Result queue credit return

interface gr_credit_if;
  import gr_pkg::*;

  logic [LANES-1:0] credit;

  modport nhop(output credit);
  modport lkfe(input credit);
endinterface
