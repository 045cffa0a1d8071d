`timescale 1ns / 1ps

module tb_gate_reset;
  import cbm_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned ResetSyncCycles = 2;
  localparam int unsigned CheckedCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic unknown_at_start;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned unknown_data_cycles = 0;

  always #1.5 clk = ~clk;

  // ports
  logic [AdcW-1:0] adc_data = '0;
  logic adc_valid = 1'b0;
  logic adc_overrange = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [ApbDataW/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic rec_tready = 1'b1;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [AxisDataW-1:0] rec_tdata;
  logic rec_tvalid;
  logic rec_tlast;
  logic pps_strobe;
  logic [CodeW-1:0] pps_code;
  logic ref10m_strobe;
  logic [CodeW-1:0] ref10m_code;
  logic prog_strobe;
  logic [CodeW-1:0] prog_code;
  logic [DacW-1:0] dac_data;
  logic tx_on;
  logic time_valid;
  logic irq;

  cbm_top_small u_netlist (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_data_i     (adc_data),
      .adc_valid_i    (adc_valid),
      .adc_overrange_i(adc_overrange),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .rec_tdata_o    (rec_tdata),
      .rec_tvalid_o   (rec_tvalid),
      .rec_tready_i   (rec_tready),
      .rec_tlast_o    (rec_tlast),
      .pps_strobe_o   (pps_strobe),
      .pps_code_o     (pps_code),
      .ref10m_strobe_o(ref10m_strobe),
      .ref10m_code_o  (ref10m_code),
      .prog_strobe_o  (prog_strobe),
      .prog_code_o    (prog_code),
      .dac_data_o     (dac_data),
      .tx_on_o        (tx_on),
      .time_valid_o   (time_valid),
      .irq_o          (irq)
  );

  logic [9:0] control;
  assign control = {
    pready, pslverr, rec_tvalid, rec_tlast, pps_strobe, ref10m_strobe, prog_strobe, tx_on,
    time_valid, irq
  };

  // every register starts unknown; the reset alone must make the controls known
  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    unknown_at_start = $isunknown(control);
    if (!unknown_at_start) $display("ERROR: control outputs known before the first reset");
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.7 rst_n = 1'b1;
    repeat (ResetSyncCycles + 1) @(posedge clk);

    repeat (CheckedCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        failed++;
        if (failed <= 10) begin
          $display("ERROR: unknown control output at %0t: pready %b pslverr %b rec_tvalid %b rec_tlast %b pps %b ten %b prog %b tx_on %b time_valid %b irq %b",
                   $time, pready, pslverr, rec_tvalid, rec_tlast, pps_strobe, ref10m_strobe,
                   prog_strobe, tx_on, time_valid, irq);
        end
      end else begin
        passed++;
      end
      if ($isunknown({pps_code, ref10m_code, prog_code, dac_data, rec_tdata, prdata})) begin
        unknown_data_cycles++;
      end
    end

    $display("cycles with an unknown data output (not checked): %0d", unknown_data_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != CheckedCycles || !unknown_at_start) $fatal(1, "control outputs unknown after reset");
    $finish;
  end

endmodule
