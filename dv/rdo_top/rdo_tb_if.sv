// Ports of the readout block as seen by the testbench classes
interface rdo_tb_if;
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
  logic   [          AXIS_W-1:0] round_axis_tdata;
  logic                          round_axis_tvalid;
  logic                          round_axis_tready;
  logic                          round_axis_tlast;
  logic   [    ROUND_USER_W-1:0] round_axis_tuser;
  logic   [          AXIS_W-1:0] decoder_axis_tdata;
  logic                          decoder_axis_tvalid;
  logic                          decoder_axis_tready;
  logic                          decoder_axis_tlast;
  logic                          decoder_axis_tuser;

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
  logic                          dec_rst_n;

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

  // Edge counts, stepped just before each rising edge
  longint                        fe_cycle;
  longint                        clk_cycle;
  int                            fe_ps;
  int                            clk_ps;

endinterface
