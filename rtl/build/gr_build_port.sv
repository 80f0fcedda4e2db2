// Route rebuilder control port

module gr_build_port
  import gr_pkg::*;
  import gr_build_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst,
    input  state_e                     state,
    input  logic      [   LEVEL_W-1:0] cur,
    input  logic      [   NODE_AW-1:0] root_addr,
    input  root_ext_t                  root_ext_q,
    input  node_t                      lv_node         [LEVELS],
    input  logic      [   NODE_AW-1:0] lv_index        [LEVELS],
    input  node_t                      walk_node_q,
    input  logic      [    STRIDE-1:0] walk_index,
    input  logic                       lanes_rd_en,
    input  logic      [RUN_ROW_AW-1:0] lanes_rd_row,
    input  node_t                      new_node_q,
    input  logic      [   NODE_AW-1:0] new_index_q,
    input  logic                       cp2_valid,
    input  logic      [RUN_ROW_AW-1:0] cp2_run_row,
    input  logic      [ RUN_BANKS-1:0] cp2_mask,
    input  run_t      [ RUN_BANKS-1:0] cp2_data,
    input  logic      [ RUN_BANKS-1:0] cover_write_mask,
    input  logic      [RUN_ROW_AW-1:0] cover_run_row,
    input  node_t                      cover_node_word,
    input  logic      [ RUN_BANKS-1:0] cover_run_wmask,
    input  run_t      [ RUN_BANKS-1:0] cover_run_wdata,
    input  publish_e                   pub_kind,
    input  logic      [   LEVEL_W-1:0] pub_level,
    input  logic                       pub_write,
    input  logic                       pub_node_valid,
    input  node_t                      pub_node,
    input  logic      [    RUN_AW-1:0] pub_addr,
    input  run_t                       pub_run,
    output logic      [   LEVEL_W-1:0] drv_level,
    output logic                       drv_node_en,
    output logic                       drv_node_we,
    output logic      [   NODE_AW-1:0] drv_node_addr,
    output node_t                      drv_node_wdata,
    output root_ext_t                  drv_root_wdata,
    output logic                       drv_run_en,
    output logic                       drv_run_we,
    output logic      [RUN_ROW_AW-1:0] drv_run_row,
    output logic      [ RUN_BANKS-1:0] drv_run_wmask,
    output run_t      [ RUN_BANKS-1:0] drv_run_wdata,
    output logic      [     LAT_W-1:0] stream_rd_extra,
    output logic                       rd_ready,
    output logic                       wr_done
);

  // Control-copy latencies less one cycle, per level
  logic [LAT_W-1:0] node_rd_extra[LEVELS];
  logic [LAT_W-1:0] run_rd_extra [LEVELS];
  logic [LAT_W-1:0] node_wr_extra[LEVELS];
  logic [LAT_W-1:0] run_wr_extra [LEVELS];
  logic [LAT_W-1:0] rd_left;
  logic [LAT_W-1:0] wr_extra;
  logic [LAT_W-1:0] wr_left;
  logic [LAT_W-1:0] wr_left_next;

  for (genvar level = 0; level < LEVELS; level++) begin : g_lat
    assign node_rd_extra[level] = LAT_W'(NODE_CTL_RD_LAT[level] - 1);
    assign run_rd_extra[level]  = LAT_W'(RUN_CTL_RD_LAT[level] - 1);
    assign node_wr_extra[level] = LAT_W'(NODE_WR_LAT[level] - 1);
    assign run_wr_extra[level]  = LAT_W'(RUN_WR_LAT[level] - 1);
  end

  assign stream_rd_extra = run_rd_extra[cur];

  // Drive the control port
  always_comb begin
    drv_level = cur;
    drv_node_en = 1'b0;
    drv_node_we = 1'b0;
    drv_node_addr = (cur == '0) ? root_addr : lv_index[cur];
    drv_node_wdata = new_node_q;
    drv_root_wdata = root_ext_q;
    drv_run_en = 1'b0;
    drv_run_we = 1'b0;
    drv_run_row = '0;
    drv_run_wmask = '0;
    drv_run_wdata = '0;
    unique case (state)
      ST_DFLT_READ, ST_NODE_READ: begin
        drv_node_en = 1'b1;
      end
      ST_DFLT_WRITE: begin
        drv_level = '0;
        drv_node_en = 1'b1;
        drv_node_we = 1'b1;
        drv_node_addr = root_addr;
        drv_node_wdata = lv_node[0];
      end
      ST_WALK_RUN_READ: begin
        drv_run_en  = !node_is_sparse(walk_node_q);
        drv_run_row = RUN_ROW_AW'(dense_run_addr(walk_node_q, walk_index) >> RUN_BANK_W);
      end
      ST_STREAM: begin
        drv_run_en  = lanes_rd_en;
        drv_run_row = lanes_rd_row;
      end
      ST_RUN_COPY: begin
        drv_run_en = cp2_valid;
        drv_run_we = 1'b1;
        drv_run_row = cp2_run_row;
        drv_run_wmask = cp2_mask;
        drv_run_wdata = cp2_data;
      end
      ST_NODE_WRITE: begin
        drv_node_en   = 1'b1;
        drv_node_we   = 1'b1;
        drv_node_addr = new_index_q;
      end
      ST_COVER_ROW: begin
        drv_run_en  = !node_is_sparse(lv_node[cur]);
        drv_run_row = cover_run_row;
      end
      ST_COVER_WRITE: begin
        if (node_is_sparse(lv_node[cur])) begin
          drv_node_en = (cover_write_mask != '0);
          drv_node_we = 1'b1;
          drv_node_wdata = cover_node_word;
        end else begin
          drv_run_en = (cover_write_mask != '0);
          drv_run_we = 1'b1;
          drv_run_row = cover_run_row;
          drv_run_wmask = cover_run_wmask;
          drv_run_wdata = cover_run_wdata;
        end
      end
      ST_COVER_READ: begin
        drv_node_en = 1'b1;
      end
      ST_PUBLISH: begin
        drv_level = pub_level;
        drv_node_addr = (pub_level == '0) ? root_addr : lv_index[pub_level];
        if (pub_kind == PUB_ROOT) begin
          drv_node_en = pub_write;
          drv_node_we = 1'b1;
          drv_node_wdata = pub_node_valid ? new_node_q : '0;
          drv_root_wdata.node_valid = pub_node_valid;
        end else if (node_is_sparse(lv_node[pub_level])) begin
          drv_node_en = pub_write;
          drv_node_we = 1'b1;
          drv_node_wdata = pub_node;
        end else begin
          drv_run_en = pub_write;
          drv_run_we = 1'b1;
          drv_run_row = RUN_ROW_AW'(pub_addr >> RUN_BANK_W);
          drv_run_wmask = RUN_BANKS'(1) << pub_addr[RUN_BANK_W-1:0];
          drv_run_wdata = {RUN_BANKS{pub_run}};
        end
      end
      default: begin
      end
    endcase
  end

  // Wait for the data of a single control read
  // The level is known only at run time, so the wait is loaded from its
  // latency when the read is presented. Row streams time themselves in
  // gr_build_lanes.
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_left <= '0;
    end else if (drv_node_en && !drv_node_we) begin
      rd_left <= node_rd_extra[drv_level];
    end else if (drv_run_en && !drv_run_we && (state != ST_STREAM)) begin
      rd_left <= run_rd_extra[drv_level];
    end else if (rd_left != '0) begin
      rd_left <= rd_left - 1'b1;
    end
  end

  assign rd_ready = (rd_left == '0);

  // Count down to the array update of the latest write
  // A publish and a completion wait for it, because the tables of other
  // levels can land their writes later than the parent's.
  always_comb begin
    wr_extra = '0;
    if (drv_node_en && drv_node_we) begin
      wr_extra = node_wr_extra[drv_level];
    end else if (drv_run_en && drv_run_we) begin
      wr_extra = run_wr_extra[drv_level];
    end
    wr_left_next = (wr_left != '0) ? wr_left - 1'b1 : '0;
    if (wr_extra > wr_left_next) begin
      wr_left_next = wr_extra;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_left <= '0;
    end else begin
      wr_left <= wr_left_next;
    end
  end

  assign wr_done = (wr_left == '0);

endmodule
