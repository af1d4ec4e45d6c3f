// Round release and fill level of the window store
interface ufd_store_ctl_if;
  import ufd_pkg::*;

  logic                     free_valid;
  logic [LAYER_COUNT_W-1:0] free_count;
  logic [BACKLOG_W-1:0]     backlog;
  slot_t                    tail_slot;

  modport controller(output free_valid, output free_count, input backlog, input tail_slot);
  modport store(input free_valid, input free_count, output backlog, output tail_slot);
endinterface
