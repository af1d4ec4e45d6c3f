// Calibration table access from the register block. The request holds until done, which is
// high for one cycle with the read word.
interface ufd_rdo_table_if;
  import ufd_rdo_pkg::*;

  logic                    request;
  logic                    write;
  kind_e                   kind;
  qubit_t                  qubit;
  logic   [CAL_WORD_W-1:0] word;
  logic   [APB_DATA_W-1:0] wdata;
  logic   [APB_DATA_W-1:0] wmask;
  logic                    done;
  logic   [APB_DATA_W-1:0] rdata;

  modport requester(
      output request,
      output write,
      output kind,
      output qubit,
      output word,
      output wdata,
      output wmask,
      input done,
      input rdata
  );
  modport server(
      input request,
      input write,
      input kind,
      input qubit,
      input word,
      input wdata,
      input wmask,
      output done,
      output rdata
  );
endinterface
