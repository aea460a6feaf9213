// Reset and AXI handshake rules at the ports of tf_top
module tf_top_chk (
    input clk,
    input rst_n,
    input top_rst_n,
    input top_unit_rst_n,

    input s_axil_awready,
    input s_axil_wready,
    input s_axil_bvalid,
    input s_axil_arready,
    input s_axil_rvalid,

    input         m_axi_awvalid,
    input         m_axi_awready,
    input [  3:0] m_axi_awid,
    input [ 39:0] m_axi_awaddr,
    input [  7:0] m_axi_awlen,
    input [  2:0] m_axi_awuser,
    input         m_axi_wvalid,
    input         m_axi_wready,
    input [255:0] m_axi_wdata,
    input         m_axi_wlast,
    input         m_axi_bready,
    input         m_axi_arvalid,
    input         m_axi_arready,
    input [  3:0] m_axi_arid,
    input [ 39:0] m_axi_araddr,
    input [  7:0] m_axi_arlen,
    input [  2:0] m_axi_aruser,
    input         m_axi_rready
);

  // nothing offered or taken while the synchronized reset is low
  a_quiet_in_reset :
  assert property (@(posedge clk) !top_rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid &&
      !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
  else $error("tf_top handshake signal high during reset");

  a_slave_waits_for_units :
  assert property (@(posedge clk) !top_unit_rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready)
  else $error("tf_top register slave ready while the units are in reset");

  // master requests held with a stable payload
  a_aw_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awuser}
  ))
  else $error("tf_top AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wdata[31:0]
  ))
  else $error("tf_top W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_aruser}
  ))
  else $error("tf_top AR dropped or changed before arready");

  // queue manager traffic carries the client 0 ID
  a_qm_ids :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_arvalid |-> m_axi_arid == 4'd0)
  else $error("tf_top read with ID %0d while only tf_qm issues reads", m_axi_arid);

endmodule

bind tf_top tf_top_chk u_tf_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .top_rst_n     (top_rst_n),
    .top_unit_rst_n(top_unit_rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awuser  (m_axi_awuser),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_aruser  (m_axi_aruser),
    .m_axi_rready  (m_axi_rready)
);
