module cbm_mf
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input mf_token_t token_i,
    input chan_cfg_t chan_cfg_i[NumChannels],

    input  ram_req_t ram_req_i,
    output ram_rsp_t ram_rsp_o,

    output mf_token_t token_o,
    output logic [NumChannels-1:0] saturation_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned LineLen = MfTaps - 1;
  localparam int unsigned Center = MfUnique - 1;
  localparam int unsigned CoefFracW = 16;
  localparam int unsigned PreW = DemodW + 1;
  localparam int unsigned ProductW = PreW + MfCoefW;
  localparam int unsigned SumW = ProductW + $clog2(MfUnique);
  localparam int unsigned WideW = SumW - CoefFracW;
  localparam int unsigned ProductStages = 2;
  localparam int unsigned Latency = 5 + ProductStages;
  localparam int unsigned HeaderDelay = Latency - 1;
  localparam int unsigned TapAddrW = 5;
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (CoefFracW - 1);
  localparam logic signed [DemodW-1:0] OutMax = {1'b0, {(DemodW - 1) {1'b1}}};
  localparam logic signed [DemodW-1:0] OutMin = {1'b1, {(DemodW - 1) {1'b0}}};

  typedef logic signed [MfCoefW-1:0] coef_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [SumW-1:0] sum_t;

  typedef struct packed {
    logic slot;
    channel_t channel;
    frame_t frame;
    logic data_valid;
    logic channel_reset;
    gen_t gen;
  } header_t;

  header_t header_in;

  assign header_in = '{
          slot: token_i.slot,
          channel: token_i.channel,
          frame: token_i.frame,
          data_valid: token_i.data_valid,
          channel_reset: token_i.channel_reset,
          gen: token_i.gen
      };

  // coefficient access decode
  logic access;
  logic access_ok;
  logic access_absent;
  logic [TapAddrW-1:0] access_tap;
  channel_t access_channel;
  logic [RamAddrW-TapAddrW-ChannelW-1:0] access_high;
  logic [NumChannels-1:0] coef_write;
  coef_t coef_read[NumChannels];
  ram_rsp_t rsp_q;

  assign {access_high, access_channel, access_tap} = ram_req_i.addr;
  assign access = ram_req_i.req && !rsp_q.ack;

  // per-channel delay line and coefficients
  logic in_range;
  logic [IndexW-1:0] index;
  logic shift;
  demod_sample_t newest;
  demod_sample_t [LineLen-1:0] line_read[NumChannels];
  coef_t [MfUnique-1:0] coef_of[NumChannels];
  logic [NumChannels-1:0] enabled;

  assign in_range = (int'(token_i.channel) < NumChannels);
  assign index = token_i.channel[IndexW-1:0];
  assign shift = token_i.slot && in_range;
  assign newest = token_i.data_valid ? token_i.sample : '0;

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    demod_sample_t [LineLen-1:0] line_q;
    coef_t [MfUnique-1:0] coef_q;

    // the reset token's own sample enters an empty line
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q <= '0;
      end else if (shift && (index == IndexW'(c))) begin
        if (token_i.channel_reset) begin
          line_q <= {{(LineLen - 1) {DemodW'(0), DemodW'(0)}}, newest};
        end else begin
          line_q <= {line_q[LineLen-2:0], newest};
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        coef_q <= '0;
      end else if (coef_write[c]) begin
        coef_q[access_tap] <= ram_req_i.wdata[MfCoefW-1:0];
      end
    end

    assign line_read[c] = line_q;
    assign coef_of[c]   = coef_q;
    assign coef_read[c] = (int'(access_tap) < MfUnique) ? coef_q[access_tap] : '0;
    assign enabled[c]   = chan_cfg_i[c].enable;
  end

  // coefficient port, open only while the channel is disabled, with the
  // windows of absent channels reading as zero and ignoring writes
  assign access_absent = (access_high == '0) && (int'(access_channel) >= NumChannels);
  assign access_ok = (access_high == '0) && (int'(access_channel) < NumChannels) &&
      (int'(access_tap) < MfUnique) && !enabled[access_channel[IndexW-1:0]];

  for (genvar c = 0; c < NumChannels; c++) begin : g_write
    assign coef_write[c] = access && access_ok && ram_req_i.we &&
        (access_channel[IndexW-1:0] == IndexW'(c));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ack   <= access;
      rsp_q.err   <= access && !access_ok && !access_absent;
      rsp_q.rdata <= '0;
      if (access && access_ok && !ram_req_i.we) begin
        rsp_q.rdata <= ApbDataW'(signed'(coef_read[access_channel[IndexW-1:0]]));
      end
    end
  end

  assign ram_rsp_o = rsp_q;

  header_t header_delay_q[HeaderDelay];

  // symmetric pairs added ahead of the multipliers
  demod_sample_t [MfTaps-1:0] window;
  pre_t pre_re[MfUnique];
  pre_t pre_im[MfUnique];

  always_comb begin
    window = '0;
    window[0] = newest;
    if (in_range && !token_i.channel_reset) begin
      window[MfTaps-1:1] = line_read[index];
    end
  end

  always_comb begin
    for (int k = 0; k < Center; k++) begin
      pre_re[k] = PreW'(window[k].re) + PreW'(window[MfTaps-1-k].re);
      pre_im[k] = PreW'(window[k].im) + PreW'(window[MfTaps-1-k].im);
    end
    pre_re[Center] = PreW'(window[Center].re);
    pre_im[Center] = PreW'(window[Center].im);
  end

  pre_t pre_re_q1[MfUnique];
  pre_t pre_im_q1[MfUnique];
  pre_t operand_q1[MfUnique];
  coef_t coef_q1[MfUnique];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < MfUnique; k++) begin
        pre_re_q1[k] <= '0;
        pre_im_q1[k] <= '0;
        operand_q1[k] <= '0;
        coef_q1[k] <= '0;
      end
    end else begin
      for (int k = 0; k < MfUnique; k++) begin
        if (!token_i.slot) operand_q1[k] <= pre_im_q1[k];
        else if (shift) operand_q1[k] <= pre_re[k];
        else operand_q1[k] <= pre_re_q1[k];
      end
      if (shift) begin
        for (int k = 0; k < MfUnique; k++) begin
          pre_re_q1[k] <= pre_re[k];
          pre_im_q1[k] <= pre_im[k];
          coef_q1[k]   <= coef_of[index][k];
        end
      end
    end
  end

  // one bank of multipliers, real part then imaginary part
  // The part is chosen a cycle early to keep the multiplier inputs free of selects.
  product_t product_q3[MfUnique];
  logic [MfUnique-1:0] product_valid;
  logic operand_valid_q1;

  // a part carries a sample when its token is in range and has data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q1 <= 1'b0;
    end else if (token_i.slot) begin
      operand_valid_q1 <= shift && token_i.data_valid;
    end else begin
      operand_valid_q1 <= header_delay_q[0].slot && header_delay_q[0].data_valid &&
          (int'(header_delay_q[0].channel) < NumChannels);
    end
  end

  for (genvar k = 0; k < MfUnique; k++) begin : g_product
    cbm_mul_pipe #(
        .AW(PreW),
        .BW(MfCoefW),
        .Stages(ProductStages)
    ) u_product (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(operand_valid_q1),
        .a_i(operand_q1[k]),
        .b_i(coef_q1[k]),
        .valid_o(product_valid[k]),
        .product_o(product_q3[k])
    );
  end

  // adder tree in two stages, rounding constant folded into the last group
  localparam int unsigned Groups = (MfUnique + 3) / 4;

  sum_t group_q4[Groups];
  logic group_valid_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < Groups; g++) begin
        group_q4[g] <= '0;
      end
      group_valid_q4 <= 1'b0;
    end else begin
      group_valid_q4 <= &product_valid;
      for (int g = 0; g < Groups; g++) begin
        sum_t acc;
        acc = (g == Groups - 1) ? RoundHalf : '0;
        for (int k = 4 * g; k < 4 * g + 4; k++) begin
          if (k < MfUnique) begin
            acc = acc + SumW'(product_q3[k]);
          end
        end
        group_q4[g] <= acc;
      end
    end
  end

  sum_t total_q5;
  logic total_valid_q5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q5 <= '0;
      total_valid_q5 <= 1'b0;
    end else begin
      sum_t acc;
      acc = '0;
      for (int g = 0; g < Groups; g++) begin
        acc = acc + group_q4[g];
      end
      total_q5 <= acc;
      total_valid_q5 <= group_valid_q4;
    end
  end

  // saturation, the real part waiting one cycle for the imaginary part
  logic signed [WideW-1:0] wide;
  logic clip;
  logic signed [DemodW-1:0] limited;

  assign wide = WideW'(total_q5 >>> CoefFracW);
  assign clip = (wide > WideW'(OutMax)) || (wide < WideW'(OutMin));
  assign limited = clip ? (wide[WideW-1] ? OutMin : OutMax) : wide[DemodW-1:0];

  logic signed [DemodW-1:0] re_q6;
  logic re_clip_q6;
  mf_token_t token_q;
  logic [NumChannels-1:0] saturation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HeaderDelay; i++) begin
        header_delay_q[i] <= '0;
      end
      re_q6   <= '0;
      re_clip_q6 <= 1'b0;
      token_q <= '0;
      saturation_q <= '0;
    end else begin
      header_delay_q[0] <= header_in;
      for (int i = 1; i < HeaderDelay; i++) begin
        header_delay_q[i] <= header_delay_q[i-1];
      end
      if (header_delay_q[HeaderDelay-2].slot) begin
        re_q6 <= limited;
        re_clip_q6 <= clip && total_valid_q5;
      end
      for (int c = 0; c < NumChannels; c++) begin
        saturation_q[c] <= header_delay_q[HeaderDelay-1].slot &&
            (re_clip_q6 || (clip && total_valid_q5)) &&
            (int'(header_delay_q[HeaderDelay-1].channel) == c);
      end
      token_q.slot <= header_delay_q[HeaderDelay-1].slot;
      token_q.channel <= header_delay_q[HeaderDelay-1].channel;
      token_q.frame <= header_delay_q[HeaderDelay-1].frame;
      token_q.data_valid <= header_delay_q[HeaderDelay-1].data_valid;
      token_q.channel_reset <= header_delay_q[HeaderDelay-1].channel_reset;
      token_q.gen <= header_delay_q[HeaderDelay-1].gen;
      if (header_delay_q[HeaderDelay-1].slot) begin
        token_q.sample.re <= header_delay_q[HeaderDelay-1].data_valid ? re_q6 : '0;
        token_q.sample.im <= header_delay_q[HeaderDelay-1].data_valid ? limited : '0;
      end
    end
  end

  assign token_o = token_q;
  assign saturation_o = saturation_q;

  `CBM_ASSERT(a_slot_spacing, token_i.slot |=> !token_i.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_ack_one_cycle, ram_rsp_o.ack |=> !ram_rsp_o.ack, clk_i, rst_ni)
  `CBM_ASSERT(a_err_with_ack, ram_rsp_o.err |-> ram_rsp_o.ack, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_write_running, |(coef_write & enabled), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_header_known, header_in, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_out_known, token_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_rsp_known, ram_rsp_o, clk_i, rst_ni)
  `CBM_ASSERT(a_saturation_with_data, |saturation_o |-> token_o.data_valid, clk_i, rst_ni)
  `CBM_COVER(c_saturated, |saturation_o, clk_i, rst_ni)
  `CBM_COVER(c_refused, ram_rsp_o.err, clk_i, rst_ni)

endmodule
