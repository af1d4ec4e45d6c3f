// Phase control of one basis decode on the shared datapath
interface ufd_ctrl_if;
  import ufd_pkg::*;

  basis_ctx_t                 ctx;
  logic                       experiment_start;
  logic                       basis_start;
  logic                       extract_start;
  logic                       extract_done;
  logic                       scan_start;
  logic                       scan_done;
  logic                       drain_start;
  logic                       drain_done;
  logic                       cluster_revived;
  logic                       basis_finish;
  logic                       basis_abort;
  logic                       peel_idle;
  logic [CLUSTER_COUNT_W-1:0] active_clusters;
  logic                       queue_overflow;
  logic                       walk_overflow;
  det_row_t                   carry_row;

  modport scheduler(output ctx, output experiment_start, output basis_start, output extract_start,
                    output scan_start, output drain_start, output basis_finish,
                    output basis_abort, input extract_done, input scan_done, input drain_done,
                    input peel_idle, input active_clusters, input queue_overflow,
                    input walk_overflow);
  modport extractor(input ctx, input basis_start, input extract_start, input basis_abort,
                    input carry_row, output extract_done);
  modport growth(input ctx, input basis_start, input scan_start, input basis_abort,
                 input cluster_revived, output scan_done);
  modport forest(input ctx, input basis_start, input drain_start, input basis_abort,
                 output drain_done, output cluster_revived, output active_clusters);
  modport queue(input basis_start, input drain_start, input basis_abort, output queue_overflow);
  modport peel(input ctx, input basis_start, input basis_abort, output peel_idle,
               output walk_overflow);
  modport commit(input ctx, input experiment_start, input basis_start, input basis_finish,
                 input basis_abort, output carry_row);
  modport monitor(input ctx, input experiment_start, input basis_start, input extract_start,
                  input extract_done, input scan_start, input scan_done, input drain_start,
                  input drain_done, input cluster_revived, input basis_finish,
                  input basis_abort, input peel_idle,
                  input active_clusters, input queue_overflow, input walk_overflow,
                  input carry_row);
endinterface
