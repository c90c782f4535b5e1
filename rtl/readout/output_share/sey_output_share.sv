module sey_output_share
  import sey_pkg::*;
#(
    parameter int Depth = OutFifoDepth
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
           sey_cfg_if.unit                        cfg,
           sey_frag_if.share                      frag,
           sey_return_if.share                    ret,
           sey_share_stat_if.share                stat,
    output logic            [NumOutputs-1:0][StreamW-1:0] m_axis_tdata_o,
    output logic            [NumOutputs-1:0]              m_axis_tvalid_o,
    input  logic            [NumOutputs-1:0]              m_axis_tready_i,
    output logic            [NumOutputs-1:0]              m_axis_tlast_o,
    output logic                                  fragment_o,
    output logic                                  ecc_single_o,
    output logic                                  ecc_double_o,
    output logic                                  framing_single_o,
    output logic                                  framing_double_o,
    output logic                                  seu_o
);
endmodule
