// AXI4-Lite slave of the register block, with one write and one read in
// flight. We apply a write in the cycle after both its address and data are
// held and sample a read in the cycle after its AR handshake, so a read and a
// write that handshake together see the value before the write. For a soft
// reset the sequencer closes the slave (regs_open low) and waits for axil_busy
// to fall, so every transfer we took reaches the registers before the reset.
module tf_qm_axil (
    input clk,
    input rst_n,
    input regs_ready,
    input regs_open,

    input         s_axil_awvalid,
    output        s_axil_awready,
    // bits 1:0 not decoded, word accesses only
    /* verilator lint_off UNUSEDSIGNAL */
    input  [15:0] s_axil_awaddr,
    // not decoded, the page decides the access
    input  [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input         s_axil_wvalid,
    output        s_axil_wready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    output        s_axil_bvalid,
    input         s_axil_bready,
    output [ 1:0] s_axil_bresp,
    input         s_axil_arvalid,
    output        s_axil_arready,
    // bits 1:0 and the protection bits not decoded, as on AW
    /* verilator lint_off UNUSEDSIGNAL */
    input  [15:0] s_axil_araddr,
    input  [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output        s_axil_rvalid,
    input         s_axil_rready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,

    output        reg_write,
    output [15:2] reg_write_addr,
    output [31:0] reg_write_data,
    output [ 3:0] reg_write_strb,
    input         reg_write_error,
    output        reg_read,
    output [15:2] reg_read_addr,
    input  [31:0] reg_read_data,
    output        axil_busy
);

  `include "tf_defs.vh"

  // write side
  reg         qm_aw_ready;
  reg         qm_aw_held;
  reg  [15:2] qm_aw_addr;
  reg         qm_w_ready;
  reg         qm_w_held;
  reg  [31:0] qm_w_data;
  reg  [ 3:0] qm_w_strb;
  reg         qm_b_valid;
  reg  [ 1:0] qm_b_resp;

  wire        qm_aw_take;
  wire        qm_w_take;
  wire        qm_write_apply;
  wire        qm_b_take;
  wire        qm_aw_held_next;
  wire        qm_w_held_next;

  assign qm_aw_take      = s_axil_awvalid & s_axil_awready;
  assign qm_w_take       = s_axil_wvalid & s_axil_wready;
  assign qm_write_apply  = qm_aw_held & qm_w_held & ~qm_b_valid & regs_ready;
  assign qm_b_take       = qm_b_valid & s_axil_bready;
  assign qm_aw_held_next = (qm_aw_held & ~qm_write_apply) | qm_aw_take;
  assign qm_w_held_next  = (qm_w_held & ~qm_write_apply) | qm_w_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_aw_ready <= 1'b0;
      qm_aw_held  <= 1'b0;
      qm_aw_addr  <= 14'd0;
      qm_w_ready  <= 1'b0;
      qm_w_held   <= 1'b0;
      qm_w_data   <= 32'd0;
      qm_w_strb   <= 4'd0;
      qm_b_valid  <= 1'b0;
      qm_b_resp   <= TF_AXI_RESP_OKAY;
    end else begin
      qm_aw_held  <= qm_aw_held_next;
      qm_w_held   <= qm_w_held_next;
      qm_aw_ready <= regs_ready & ~qm_aw_held_next;
      qm_w_ready  <= regs_ready & ~qm_w_held_next;
      if (qm_aw_take) begin
        qm_aw_addr <= s_axil_awaddr[15:2];
      end
      if (qm_w_take) begin
        qm_w_data <= s_axil_wdata;
        qm_w_strb <= s_axil_wstrb;
      end
      if (qm_write_apply) begin
        qm_b_valid <= 1'b1;
        qm_b_resp  <= reg_write_error ? TF_AXI_RESP_SLVERR : TF_AXI_RESP_OKAY;
      end else if (qm_b_take) begin
        qm_b_valid <= 1'b0;
      end
    end
  end

  // A closed slave still takes the missing half of a write that it holds,
  // because the master may offer AW and W in either order.
  assign s_axil_awready = qm_aw_ready & regs_ready & (regs_open | qm_w_held);
  assign s_axil_wready  = qm_w_ready & regs_ready & (regs_open | qm_aw_held);
  assign s_axil_bvalid  = qm_b_valid;
  assign s_axil_bresp   = qm_b_resp;

  assign reg_write      = qm_write_apply;
  assign reg_write_addr = qm_aw_addr;
  assign reg_write_data = qm_w_data;
  assign reg_write_strb = qm_w_strb;

  // read side, reg_read_data is valid two cycles after reg_read
  reg         qm_ar_ready;
  reg         qm_ar_held;
  reg  [15:2] qm_ar_addr;
  reg         qm_read_s1;
  reg         qm_read_s2;
  reg         qm_r_valid;
  reg  [31:0] qm_r_data;

  wire        qm_ar_take;
  wire        qm_r_take;
  wire        qm_read_issue;
  wire        qm_read_busy_next;

  assign qm_ar_take        = s_axil_arvalid & s_axil_arready;
  assign qm_r_take         = qm_r_valid & s_axil_rready;
  assign qm_read_issue     = qm_ar_held & ~qm_read_s1 & ~qm_read_s2 & ~qm_r_valid & regs_ready;
  assign qm_read_busy_next = qm_ar_take | (qm_ar_held & ~qm_r_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_ar_ready <= 1'b0;
      qm_ar_held  <= 1'b0;
      qm_ar_addr  <= 14'd0;
      qm_read_s1  <= 1'b0;
      qm_read_s2  <= 1'b0;
      qm_r_valid  <= 1'b0;
      qm_r_data   <= 32'd0;
    end else begin
      qm_read_s1 <= qm_read_issue;
      qm_read_s2 <= qm_read_s1;
      if (qm_ar_take) begin
        qm_ar_held <= 1'b1;
        qm_ar_addr <= s_axil_araddr[15:2];
      end else if (qm_r_take) begin
        qm_ar_held <= 1'b0;
      end
      qm_ar_ready <= regs_ready & ~qm_read_busy_next;
      if (qm_read_s2) begin
        qm_r_valid <= 1'b1;
        qm_r_data  <= reg_read_data;
      end else if (qm_r_take) begin
        qm_r_valid <= 1'b0;
      end
    end
  end

  assign s_axil_arready = qm_ar_ready & regs_ready & regs_open;
  assign s_axil_rvalid  = qm_r_valid;
  assign s_axil_rdata   = qm_r_data;
  assign s_axil_rresp   = TF_AXI_RESP_OKAY;

  assign reg_read       = qm_read_issue;
  assign reg_read_addr  = qm_ar_addr;

  // taken and not yet through the registers
  assign axil_busy      = qm_aw_held | qm_w_held | (qm_ar_held & ~qm_r_valid);

endmodule
