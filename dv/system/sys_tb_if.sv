// Ports of the readout block and the decoder link, as the testbench classes see them
interface sys_tb_if;
  import ufd_rdo_pkg::*;

  logic                          fe_clk;
  logic                          fe_rst_n;
  logic   [       RX_DATA_W-1:0] result_axis_tdata;
  logic                          result_axis_tvalid;
  logic                          result_axis_tready;
  logic                          result_axis_tlast;
  logic   [       RX_USER_W-1:0] result_axis_tuser;

  logic                          clk;
  logic                          rst_n;
  logic                          dec_rst_n;

  // Readout block to decoder
  logic   [          AXIS_W-1:0] round_tdata;
  logic                          round_tvalid;
  logic                          round_tready;
  logic                          round_tlast;
  logic   [    ROUND_USER_W-1:0] round_tuser;

  // Decoder back to the readout block
  logic   [          AXIS_W-1:0] decoded_tdata;
  logic                          decoded_tvalid;
  logic                          decoded_tready;
  logic                          decoded_tlast;
  logic                          decoded_tuser;

  logic                          feedback_valid;
  kind_e                         feedback_kind;
  group_t                        feedback_group;
  logic   [LANES*CODEWORD_W-1:0] feedback_codewords;
  logic   [           LANES-1:0] feedback_mask;

  logic                          logical_valid;
  logic                          logical_outcome;
  logic                          logical_raw;
  basis_e                        logical_basis;
  logic                          logical_ok;
  logic   [    EXPERIMENT_W-1:0] logical_experiment;

  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic   [      APB_ADDR_W-1:0] paddr;
  logic   [      APB_DATA_W-1:0] pwdata;
  logic   [    APB_DATA_W/8-1:0] pstrb;
  logic   [                 2:0] pprot;
  logic   [      APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  longint                        clk_cycle;
  longint                        fe_cycle;

endinterface
