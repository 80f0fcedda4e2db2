// Command dispatch and completion between gr_cmd and one engine

interface gr_cmd_if;
  import gr_pkg::*;

  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd_data;

  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl_data;

  modport cmd(
      output cmd_valid,
      input cmd_ready,
      output cmd_data,
      input cpl_valid,
      output cpl_ready,
      input cpl_data
  );
  modport engine(
      input cmd_valid,
      output cmd_ready,
      input cmd_data,
      output cpl_valid,
      input cpl_ready,
      output cpl_data
  );
endinterface
