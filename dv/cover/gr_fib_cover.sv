// Port-level cover points

module gr_fib_cover #(
    parameter int unsigned BEAT_W = 128,
    parameter int unsigned QUEUE_ENTRIES = 128
) (
    input logic              clk,
    input logic              rst,
    input logic              key0_tvalid,
    input logic              key0_tready,
    input logic              key1_tvalid,
    input logic              key1_tready,
    input logic              res0_tvalid,
    input logic              res0_tready,
    input logic              res1_tvalid,
    input logic              res1_tready,
    input logic              cmd_tvalid,
    input logic              cmd_tready,
    input logic [BEAT_W-1:0] cmd_tdata,
    input logic              cmd_tlast,
    input logic              cpl_tvalid,
    input logic              cpl_tready,
    input logic [BEAT_W-1:0] cpl_tdata
);

  localparam logic [7:0] ROUTE_ADD = 8'h01;
  localparam logic [7:0] ROUTE_DELETE = 8'h02;
  localparam logic [7:0] MEMBER_ADD = 8'h12;

  wire       key_fire[2];
  wire       result_fire[2];
  wire       stalled[2];
  wire       command_fire = cmd_tvalid && cmd_tready;
  wire       completion_fire = cpl_tvalid && cpl_tready;

  assign key_fire[0] = key0_tvalid && key0_tready;
  assign key_fire[1] = key1_tvalid && key1_tready;
  assign result_fire[0] = res0_tvalid && res0_tready;
  assign result_fire[1] = res1_tvalid && res1_tready;
  assign stalled[0] = res0_tvalid && !res0_tready;
  assign stalled[1] = res1_tvalid && !res1_tready;

  // Fields of beat 0 and of the completion
  wire [ 7:0] opcode = cmd_tdata[7:0];
  wire [15:0] tag = cmd_tdata[23:8];
  wire [ 9:0] vrf = cmd_tdata[41:32];
  wire [ 7:0] length = cmd_tdata[50:43];
  wire        route_opcode = opcode == ROUTE_ADD || opcode == ROUTE_DELETE;
  wire [15:0] done_tag = cpl_tdata[15:0];
  wire [ 7:0] done_opcode = cpl_tdata[23:16];
  wire [ 7:0] done_code = cpl_tdata[31:24];
  wire        done_no_change = cpl_tdata[32];

  logic        frame_open;
  int unsigned in_flight[2];
  bit          zero_deletes[bit [15:0]];
  logic [9:0]  default_vrf[bit [15:0]];
  int unsigned default_changes[bit [9:0]];
  bit          stalled_tags[2][bit [15:0]];
  logic        zero_delete_unchanged;
  logic        route_beside_default;
  logic        stall_over_route[2];

  // Follow frames, keys in flight and the commands still open
  always @(posedge clk) begin
    zero_delete_unchanged <= 1'b0;
    route_beside_default <= 1'b0;
    stall_over_route[0] <= 1'b0;
    stall_over_route[1] <= 1'b0;
    if (rst) begin
      frame_open <= 1'b0;
      in_flight[0] <= 0;
      in_flight[1] <= 0;
      zero_deletes.delete();
      default_vrf.delete();
      default_changes.delete();
      stalled_tags[0].delete();
      stalled_tags[1].delete();
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        in_flight[lane] <= in_flight[lane] + (key_fire[lane] ? 1 : 0) - (result_fire[lane] ? 1 : 0);
        if (!stalled[lane]) stalled_tags[lane].delete();
      end

      if (command_fire) frame_open <= !cmd_tlast;

      // Note beat 0 of a route command
      if (command_fire && !frame_open && route_opcode) begin
        if (length == 0) begin
          default_vrf[tag] = vrf;
          default_changes[vrf] = default_changes.exists(vrf) ? default_changes[vrf] + 1 : 1;
          if (opcode == ROUTE_DELETE) zero_deletes[tag] = 1'b1;
        end else if (default_changes.exists(vrf) && default_changes[vrf] != 0) begin
          route_beside_default <= 1'b1;
        end
        for (int lane = 0; lane < 2; lane++) if (stalled[lane]) stalled_tags[lane][tag] = 1'b1;
      end

      // Close the command on its completion
      if (completion_fire) begin
        if (done_opcode == ROUTE_DELETE && done_no_change && zero_deletes.exists(done_tag))
          zero_delete_unchanged <= 1'b1;
        if (default_vrf.exists(done_tag)) begin
          default_changes[default_vrf[done_tag]]--;
          default_vrf.delete(done_tag);
        end
        if (zero_deletes.exists(done_tag)) zero_deletes.delete(done_tag);
        for (int lane = 0; lane < 2; lane++)
        if (stalled[lane] && (done_opcode == ROUTE_ADD || done_opcode == ROUTE_DELETE) &&
            stalled_tags[lane].exists(done_tag))
          stall_over_route[lane] <= 1'b1;
      end
    end
  end

  // Ordering and queue limits
  key_at_completion :
  cover property (@(posedge clk) disable iff (rst) completion_fire && (key_fire[0] || key_fire[1]));
  result_queue_full_lane0 :
  cover property (@(posedge clk) disable iff (rst)
      in_flight[0] >= QUEUE_ENTRIES && key0_tvalid && !key0_tready);
  result_queue_full_lane1 :
  cover property (@(posedge clk) disable iff (rst)
      in_flight[1] >= QUEUE_ENTRIES && key1_tvalid && !key1_tready);
  result_stall_over_route_lane0 :
  cover property (@(posedge clk) disable iff (rst) stall_over_route[0]);
  result_stall_over_route_lane1 :
  cover property (@(posedge clk) disable iff (rst) stall_over_route[1]);
  reset_in_frame :
  cover property (@(posedge clk) rst && frame_open);

  // Error codes
  code_bad_opcode :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd1);
  code_bad_frame :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd2);
  code_bad_field :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd3);
  code_unsupported :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd6);
  code_not_member :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd10);
  code_group_full :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd11);
  code_member_exists :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd12);

  // No-change completions
  no_change_route_delete :
  cover property (@(posedge clk) disable iff (rst)
      completion_fire && done_opcode == ROUTE_DELETE && done_no_change);
  no_change_default_delete :
  cover property (@(posedge clk) disable iff (rst) zero_delete_unchanged);
  no_change_member_add :
  cover property (@(posedge clk) disable iff (rst)
      completion_fire && done_opcode == MEMBER_ADD && done_no_change);

  // Route command beside a default change
  route_beside_default_change :
  cover property (@(posedge clk) disable iff (rst) route_beside_default);

endmodule

bind gr_fib gr_fib_cover u_fib_cover (.*);
