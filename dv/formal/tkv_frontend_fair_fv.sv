// Fair acceptance harness at two and at three streams, side by side
module tkv_frontend_fair_fv
  import tkv_pkg::*;
#(
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned TAG_W = 2,
    parameter int unsigned TWO_STREAMS = 2,
    parameter int unsigned THREE_STREAMS = 3
) (
    input logic i_clk,

    // Harness at two streams
    input logic i_two_rst_n,
    input logic [TWO_STREAMS-1:0] i_two_req_valid,
    input logic [TWO_STREAMS-1:0][TAG_W-1:0] i_two_req_tag,
    input logic [TWO_STREAMS-1:0][1:0] i_two_req_op,
    input logic [TWO_STREAMS-1:0][TKV_ORDER_W-1:0] i_two_req_order,
    input logic [TWO_STREAMS-1:0][TKV_COUNT_W-1:0] i_two_req_count,
    input logic [TWO_STREAMS-1:0][TKV_REQ_PAGE_W-1:0] i_two_req_page,
    input logic [TWO_STREAMS-1:0] i_two_rsp_ready,
    input logic i_two_accept_en,
    input qcount_t [MAX_ORDER-1:0] i_two_room,
    input logic [MAX_ORDER-1:0] i_two_stocked,
    input logic [MAX_ORDER-1:0] i_two_map_busy,
    input logic i_two_table_busy,
    input logic i_two_pop,
    input logic i_two_fire,
    input logic i_two_split_write,
    input stream_t i_two_split_stream,
    input logic i_two_split_index,
    input status_e i_two_split_status,
    input count_t i_two_split_count,
    input logic i_two_merge_write,
    input stream_t i_two_merge_stream,
    input logic i_two_merge_index,
    input status_e i_two_merge_status,

    // Harness at three streams
    input logic i_three_rst_n,
    input logic [THREE_STREAMS-1:0] i_three_req_valid,
    input logic [THREE_STREAMS-1:0][TAG_W-1:0] i_three_req_tag,
    input logic [THREE_STREAMS-1:0][1:0] i_three_req_op,
    input logic [THREE_STREAMS-1:0][TKV_ORDER_W-1:0] i_three_req_order,
    input logic [THREE_STREAMS-1:0][TKV_COUNT_W-1:0] i_three_req_count,
    input logic [THREE_STREAMS-1:0][TKV_REQ_PAGE_W-1:0] i_three_req_page,
    input logic [THREE_STREAMS-1:0] i_three_rsp_ready,
    input logic i_three_accept_en,
    input qcount_t [MAX_ORDER-1:0] i_three_room,
    input logic [MAX_ORDER-1:0] i_three_stocked,
    input logic [MAX_ORDER-1:0] i_three_map_busy,
    input logic i_three_table_busy,
    input logic i_three_pop,
    input logic i_three_fire,
    input logic i_three_split_write,
    input stream_t i_three_split_stream,
    input logic i_three_split_index,
    input status_e i_three_split_status,
    input count_t i_three_split_count,
    input logic i_three_merge_write,
    input stream_t i_three_merge_stream,
    input logic i_three_merge_index,
    input status_e i_three_merge_status
);

  tkv_frontend_fv #(
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(TWO_STREAMS),
      .TAG_W      (TAG_W)
  ) u_two (
      .i_clk(i_clk),
      .i_rst_n(i_two_rst_n),
      .i_req_valid(i_two_req_valid),
      .i_req_tag(i_two_req_tag),
      .i_req_op(i_two_req_op),
      .i_req_order(i_two_req_order),
      .i_req_count(i_two_req_count),
      .i_req_page(i_two_req_page),
      .i_rsp_ready(i_two_rsp_ready),
      .i_accept_en(i_two_accept_en),
      .i_room(i_two_room),
      .i_stocked(i_two_stocked),
      .i_map_busy(i_two_map_busy),
      .i_table_busy(i_two_table_busy),
      .i_pop(i_two_pop),
      .i_fire(i_two_fire),
      .i_split_write(i_two_split_write),
      .i_split_stream(i_two_split_stream),
      .i_split_index(i_two_split_index),
      .i_split_status(i_two_split_status),
      .i_split_count(i_two_split_count),
      .i_merge_write(i_two_merge_write),
      .i_merge_stream(i_two_merge_stream),
      .i_merge_index(i_two_merge_index),
      .i_merge_status(i_two_merge_status)
  );

  tkv_frontend_fv #(
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(THREE_STREAMS),
      .TAG_W      (TAG_W)
  ) u_three (
      .i_clk(i_clk),
      .i_rst_n(i_three_rst_n),
      .i_req_valid(i_three_req_valid),
      .i_req_tag(i_three_req_tag),
      .i_req_op(i_three_req_op),
      .i_req_order(i_three_req_order),
      .i_req_count(i_three_req_count),
      .i_req_page(i_three_req_page),
      .i_rsp_ready(i_three_rsp_ready),
      .i_accept_en(i_three_accept_en),
      .i_room(i_three_room),
      .i_stocked(i_three_stocked),
      .i_map_busy(i_three_map_busy),
      .i_table_busy(i_three_table_busy),
      .i_pop(i_three_pop),
      .i_fire(i_three_fire),
      .i_split_write(i_three_split_write),
      .i_split_stream(i_three_split_stream),
      .i_split_index(i_three_split_index),
      .i_split_status(i_three_split_status),
      .i_split_count(i_three_split_count),
      .i_merge_write(i_three_merge_write),
      .i_merge_stream(i_three_merge_stream),
      .i_merge_index(i_three_merge_index),
      .i_merge_status(i_three_merge_status)
  );
endmodule
