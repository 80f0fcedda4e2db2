// Epoch tag and release

interface gr_epoch_if;
  import gr_pkg::*;

  logic [EPOCH_W-1:0]            epoch;
  logic [LANES-1:0]              admit;
  logic [LANES-1:0]              release_valid;
  logic [LANES-1:0][EPOCH_W-1:0] release_epoch;

  modport lkfe(input epoch, output admit);
  modport nhop(output release_valid, output release_epoch);
  modport alloc(output epoch, input admit, input release_valid, input release_epoch);
  modport monitor(input epoch, input admit, input release_valid, input release_epoch);
endinterface
