`include "jv_defs.vh"

// the ports between the two blocks, passed to the cluster testbench at every clock edge
module jv_cluster_top_mon (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`JV_CTX_N-1:0]      issue_wr_en,
    input wire [2*`JV_CTX_N-1:0]    issue_mark,
    input wire                      s_axis_load_tvalid,
    input wire                      s_axis_load_tready,
    input wire [255:0]              s_axis_load_tdata,
    input wire [`JV_CTX_W-1:0]      s_axis_load_tid,
    input wire                      s_axis_load_tlast,
    input wire [15:0]               s_axis_load_tuser,
    input wire                      s_axis_check_tvalid,
    input wire                      s_axis_check_tready,
    input wire [31:0]               s_axis_check_tdata,
    input wire [`JV_CTX_W-1:0]      s_axis_check_tid,
    input wire                      m_axis_store_tvalid,
    input wire                      m_axis_store_tready,
    input wire [`JV_CTX_W-1:0]      m_axis_store_tid,
    input wire                      m_axis_index_tvalid,
    input wire                      m_axis_index_tready,
    input wire [`JV_CTX_W-1:0]      m_axis_index_tid,
    input wire                      m_axis_index_tlast,
    input wire                      m_axis_index_tuser,
    input wire [`JV_CTX_N-1:0]      index_credit
);

  import "DPI-C" function void jv_cluster_top_edge(
    input int wr_en,
    input int mark,
    input int load_valid,
    input int load_ready,
    input bit [255:0] load_data,
    input int load_ctx,
    input int load_last,
    input int load_user,
    input int check_valid,
    input int check_ready,
    input int check_mask,
    input int check_ctx,
    input int store_valid,
    input int store_ready,
    input int store_ctx,
    input int index_valid,
    input int index_ready,
    input int index_ctx,
    input int index_last,
    input int index_void,
    input int credit
  );

  always @(posedge clk) begin
    if (rst_n) begin
      jv_cluster_top_edge(int'(issue_wr_en), int'(issue_mark), int'(s_axis_load_tvalid),
                          int'(s_axis_load_tready), s_axis_load_tdata, int'(s_axis_load_tid),
                          int'(s_axis_load_tlast), int'(s_axis_load_tuser), int'(s_axis_check_tvalid),
                          int'(s_axis_check_tready), int'(s_axis_check_tdata), int'(s_axis_check_tid),
                          int'(m_axis_store_tvalid), int'(m_axis_store_tready), int'(m_axis_store_tid),
                          int'(m_axis_index_tvalid), int'(m_axis_index_tready), int'(m_axis_index_tid),
                          int'(m_axis_index_tlast), int'(m_axis_index_tuser), int'(index_credit));
    end
  end

endmodule

module jv_cluster_lsu_mon (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`JV_CTX_N-1:0] req_wr_en,
    input wire [`JV_CTX_N-1:0] req_full,
    input wire [`JV_CTX_N-1:0] req_afull
);

  import "DPI-C" function void jv_cluster_lsu_edge(
    input int wr_en,
    input int full,
    input int afull
  );

  always @(posedge clk) begin
    if (rst_n) begin
      jv_cluster_lsu_edge(int'(req_wr_en), int'(req_full), int'(req_afull));
    end
  end

endmodule

bind jv_top jv_cluster_top_mon u_cluster_top_mon (
    .clk                (clk),
    .rst_n              (rst_n),
    .issue_wr_en        (issue_wr_en),
    .issue_mark         (issue_mark),
    .s_axis_load_tvalid (s_axis_load_tvalid),
    .s_axis_load_tready (s_axis_load_tready),
    .s_axis_load_tdata  (s_axis_load_tdata),
    .s_axis_load_tid    (s_axis_load_tid),
    .s_axis_load_tlast  (s_axis_load_tlast),
    .s_axis_load_tuser  (s_axis_load_tuser),
    .s_axis_check_tvalid(s_axis_check_tvalid),
    .s_axis_check_tready(s_axis_check_tready),
    .s_axis_check_tdata (s_axis_check_tdata),
    .s_axis_check_tid   (s_axis_check_tid),
    .m_axis_store_tvalid(m_axis_store_tvalid),
    .m_axis_store_tready(m_axis_store_tready),
    .m_axis_store_tid   (m_axis_store_tid),
    .m_axis_index_tvalid(m_axis_index_tvalid),
    .m_axis_index_tready(m_axis_index_tready),
    .m_axis_index_tid   (m_axis_index_tid),
    .m_axis_index_tlast (m_axis_index_tlast),
    .m_axis_index_tuser (m_axis_index_tuser),
    .index_credit       (index_credit)
);

bind jv_lsu jv_cluster_lsu_mon u_cluster_lsu_mon (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_wr_en(req_wr_en),
    .req_full (req_full),
    .req_afull(req_afull)
);
