// Synthesized small build under the name and parameters of the RTL top.
module smp_top #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16
) (
    input wire clk_sys,
    input wire rst_sys_n,

    // SECTOR LINKS
    input wire [     NUM_BARREL+NUM_ENDCAP-1:0] lnk_clk,
    input wire [     NUM_BARREL+NUM_ENDCAP-1:0] lnk_rst_n,
    input wire [16*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_data,
    input wire [ 2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_charisk,
    input wire [ 2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_code_err,
    input wire [ 2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_disp_err,

    // TTC
    input wire ttc_bcr,
    input wire ttc_ecr,
    input wire ttc_l1a,

    // APB4
    input  wire [15:0] apb_paddr,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    // OUTPUT FRAMES
    output wire [63:0] tx0_data,
    output wire        tx0_sof,
    output wire [63:0] tx1_data,
    output wire        tx1_sof,

    // READOUT
    output wire [63:0] ro_tdata,
    output wire        ro_tvalid,
    input  wire        ro_tready,
    output wire        ro_tlast,
    output wire        busy,

    // CANDIDATE EXCHANGE
    output wire [62:0] xl_tx_data,
    output wire [62:0] xu_tx_data,
    input  wire [62:0] xl_rx_data,
    input  wire [62:0] xu_rx_data
);

  // The netlist is synthesized for the small build only.
  generate
    if (NUM_BARREL != 8 || NUM_ENDCAP != 16) begin : g_build_error
      initial begin
        $display("FAIL: the gate netlist is the small build, not %0d barrel and %0d endcap links",
                 NUM_BARREL, NUM_ENDCAP);
        $finish;
      end
    end
  endgenerate

  smp_top_netlist u_netlist (
      .clk_sys     (clk_sys),
      .rst_sys_n   (rst_sys_n),
      .lnk_clk     (lnk_clk),
      .lnk_rst_n   (lnk_rst_n),
      .lnk_data    (lnk_data),
      .lnk_charisk (lnk_charisk),
      .lnk_code_err(lnk_code_err),
      .lnk_disp_err(lnk_disp_err),
      .ttc_bcr     (ttc_bcr),
      .ttc_ecr     (ttc_ecr),
      .ttc_l1a     (ttc_l1a),
      .apb_paddr   (apb_paddr),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .irq         (irq),
      .tx0_data    (tx0_data),
      .tx0_sof     (tx0_sof),
      .tx1_data    (tx1_data),
      .tx1_sof     (tx1_sof),
      .ro_tdata    (ro_tdata),
      .ro_tvalid   (ro_tvalid),
      .ro_tready   (ro_tready),
      .ro_tlast    (ro_tlast),
      .busy        (busy),
      .xl_tx_data  (xl_tx_data),
      .xu_tx_data  (xu_tx_data),
      .xl_rx_data  (xl_rx_data),
      .xu_rx_data  (xu_rx_data)
  );

endmodule
