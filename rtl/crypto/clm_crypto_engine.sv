// Crypto engine of one direction

module clm_crypto_engine
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit RECEIVE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic    in_valid,
    output logic    in_ready,
    input  cry_in_t in_data,

    output logic     out_valid,
    input  logic     out_ready,
    output cry_out_t out_data,

    output logic                      key_req_valid,
    input  logic                      key_req_ready,
    output logic     [KEY_SLOT_W-1:0] key_req_slot,
    input  logic                      key_rsp_valid,
    input  key_rsp_t                  key_rsp
);

  localparam int unsigned ITEM_DEPTH = 8;
  localparam int unsigned FINISH_DEPTH = 2;

  logic                              ctr_ctx_valid;
  logic                              ctr_ctx_ready;
  ctr_ctx_t                          ctr_ctx;
  logic                              mac_ctx_valid;
  logic                              mac_ctx_ready;
  mac_ctx_t                          mac_ctx;
  logic                              front_item_valid;
  logic                              front_item_ready;
  item_t                             front_item;
  logic                              front_finish_valid;
  logic                              front_finish_ready;
  finish_t                           front_finish;
  logic                              item_valid;
  logic                              item_ready;
  item_t                             item;
  logic     [  $clog2(ITEM_DEPTH):0] item_count;
  logic                              finish_valid;
  logic                              finish_ready;
  finish_t                           finish;
  logic     [$clog2(FINISH_DEPTH):0] finish_count;
  logic                              mask_valid;
  logic                              mask_ready;
  logic     [           BLOCK_W-1:0] mask;
  logic                              stream_valid;
  logic                              stream_ready;
  logic     [           BLOCK_W-1:0] stream;
  logic                              mac_data_valid;
  logic                              mac_data_ready;
  logic     [           BLOCK_W-1:0] mac_data;
  logic                              tag_valid;
  logic                              tag_ready;
  logic     [           BLOCK_W-1:0] tag;

  clm_crypto_front #(
      .RECEIVE(RECEIVE)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .key_req_valid(key_req_valid),
      .key_req_ready(key_req_ready),
      .key_req_slot (key_req_slot),
      .key_rsp_valid(key_rsp_valid),
      .key_rsp      (key_rsp),
      .ctr_ctx_valid(ctr_ctx_valid),
      .ctr_ctx_ready(ctr_ctx_ready),
      .ctr_ctx      (ctr_ctx),
      .mac_ctx_valid(mac_ctx_valid),
      .mac_ctx_ready(mac_ctx_ready),
      .mac_ctx      (mac_ctx),
      .item_valid   (front_item_valid),
      .item_ready   (front_item_ready),
      .item         (front_item),
      .finish_valid (front_finish_valid),
      .finish_ready (front_finish_ready),
      .finish       (front_finish)
  );

  // Items and end-of-frame facts in frame order
  clm_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_item_valid),
      .in_ready (front_item_ready),
      .in_data  (front_item),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item),
      .count    (item_count)
  );

  clm_fifo #(
      .WIDTH($bits(finish_t)),
      .DEPTH(FINISH_DEPTH)
  ) u_finish_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_finish_valid),
      .in_ready (front_finish_ready),
      .in_data  (front_finish),
      .out_valid(finish_valid),
      .out_ready(finish_ready),
      .out_data (finish),
      .count    (finish_count)
  );

  clm_crypto_ctr u_ctr (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_valid   (ctr_ctx_valid),
      .ctx_ready   (ctr_ctx_ready),
      .ctx         (ctr_ctx),
      .mask_valid  (mask_valid),
      .mask_ready  (mask_ready),
      .mask        (mask),
      .stream_valid(stream_valid),
      .stream_ready(stream_ready),
      .stream      (stream)
  );

  clm_crypto_mac u_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_valid (mac_ctx_valid),
      .ctx_ready (mac_ctx_ready),
      .ctx       (mac_ctx),
      .data_valid(mac_data_valid),
      .data_ready(mac_data_ready),
      .data      (mac_data),
      .tag_valid (tag_valid),
      .tag_ready (tag_ready),
      .tag       (tag)
  );

  clm_crypto_out #(
      .RECEIVE(RECEIVE)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .finish_valid(finish_valid),
      .finish_ready(finish_ready),
      .finish      (finish),
      .stream_valid(stream_valid),
      .stream_ready(stream_ready),
      .stream      (stream),
      .mask_valid  (mask_valid),
      .mask_ready  (mask_ready),
      .mask        (mask),
      .mac_valid   (mac_data_valid),
      .mac_ready   (mac_data_ready),
      .mac_data    (mac_data),
      .tag_valid   (tag_valid),
      .tag_ready   (tag_ready),
      .tag         (tag),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data)
  );

endmodule
