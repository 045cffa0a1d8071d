// stands in for cbm_top in the system testbench, so that it drives the small build's netlist
module cbm_top
  import cbm_pkg::*;
#(
    parameter int unsigned NumInputs   = 1,
    parameter int unsigned NumChannels = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumInputs-1:0][AdcW-1:0] adc_data_i,
    input logic [NumInputs-1:0] adc_valid_i,
    input logic [NumInputs-1:0] adc_overrange_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [ApbDataW/8-1:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic [AxisDataW-1:0] rec_tdata_o,
    output logic rec_tvalid_o,
    input logic rec_tready_i,
    output logic rec_tlast_o,
    output logic pps_strobe_o,
    output logic [CodeW-1:0] pps_code_o,
    output logic ref10m_strobe_o,
    output logic [CodeW-1:0] ref10m_code_o,
    output logic prog_strobe_o,
    output logic [CodeW-1:0] prog_code_o,
    output logic [DacW-1:0] dac_data_o,
    output logic tx_on_o,
    output logic time_valid_o,
    output logic irq_o
);

  if (NumInputs != 1 || NumChannels != 2) begin : g_size_check
    $fatal(1, "the netlist is the small build, with one input and two channels");
  end

  cbm_top_small u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_data_i     (adc_data_i),
      .adc_valid_i    (adc_valid_i),
      .adc_overrange_i(adc_overrange_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .rec_tdata_o    (rec_tdata_o),
      .rec_tvalid_o   (rec_tvalid_o),
      .rec_tready_i   (rec_tready_i),
      .rec_tlast_o    (rec_tlast_o),
      .pps_strobe_o   (pps_strobe_o),
      .pps_code_o     (pps_code_o),
      .ref10m_strobe_o(ref10m_strobe_o),
      .ref10m_code_o  (ref10m_code_o),
      .prog_strobe_o  (prog_strobe_o),
      .prog_code_o    (prog_code_o),
      .dac_data_o     (dac_data_o),
      .tx_on_o        (tx_on_o),
      .time_valid_o   (time_valid_o),
      .irq_o          (irq_o)
  );

endmodule
