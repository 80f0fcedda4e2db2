// Next-hop and ECMP table update port

interface gr_nhop_wr_if;
  import gr_pkg::*;

  // Next-hop write to both lane copies
  logic                       nh_we;
  logic [NH_W-1:0]            nh_addr;
  logic [NH_DATA_W-1:0]       nh_wdata;

  // Bucket write to every copy
  logic                       bkt_we;
  logic [BUCKET_AW-1:0]       bkt_addr;
  logic [NH_W-1:0]            bkt_wdata;

  // Control copy read of one row of RUN_BANKS buckets, data after the read latency
  logic                       bkt_re;
  logic [BUCKET_AW-RUN_BANK_W-1:0] bkt_row;
  logic [RUN_BANKS-1:0][NH_W-1:0]  bkt_rdata;

  // Groups with at least one member
  logic [GROUPS-1:0]          group_live;

  modport upd(
      output nh_we,
      output nh_addr,
      output nh_wdata,
      output bkt_we,
      output bkt_addr,
      output bkt_wdata,
      output bkt_re,
      output bkt_row,
      input bkt_rdata,
      output group_live
  );
  modport tables(
      input nh_we,
      input nh_addr,
      input nh_wdata,
      input bkt_we,
      input bkt_addr,
      input bkt_wdata,
      input bkt_re,
      input bkt_row,
      output bkt_rdata,
      input group_live
  );
endinterface
