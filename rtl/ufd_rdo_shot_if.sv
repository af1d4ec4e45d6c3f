// Shot log control and read access from the register block. A read request holds until done.
interface ufd_rdo_shot_if;
  import ufd_rdo_pkg::*;

  logic                      arm;
  logic                      disarm;
  qubit_t                    qubit;
  kind_e                     kind;
  logic                      enabled;
  logic   [SHOT_LEVEL_W-1:0] level;
  logic                      request;
  logic                      read_state;
  logic   [ SHOT_ADDR_W-1:0] addr;
  logic                      done;
  logic   [  APB_DATA_W-1:0] rdata;

  modport requester(
      output arm,
      output disarm,
      output qubit,
      output kind,
      output request,
      output read_state,
      output addr,
      input enabled,
      input level,
      input done,
      input rdata
  );
  modport server(
      input arm,
      input disarm,
      input qubit,
      input kind,
      input request,
      input read_state,
      input addr,
      output enabled,
      output level,
      output done,
      output rdata
  );
endinterface
