// APB4 master with the response rules of the register port, mirroring writes into the scoreboard
package rdo_tb_apb_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_scoreboard_pkg::*;

  class rdo_apb;
    virtual rdo_tb_if vif;
    rdo_scoreboard    scoreboard;
    bit               locked;
    longint           aligned_time;
    longint           accesses;
    longint           errors_seen;
    int               worst_cal_waits;
    int               worst_shot_waits;
    int               last_waits;

    function new(virtual rdo_tb_if vif, rdo_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      locked = 0;
      aligned_time = -1;
      accesses = 0;
      errors_seen = 0;
      worst_cal_waits = 0;
      worst_shot_waits = 0;
      last_waits = 0;
    endfunction

    function void idle_bus();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 8'($urandom);
      vif.pwdata = $urandom;
      vif.pstrb = 4'($urandom);
      vif.pprot = 3'($urandom);
    endfunction

    function int wait_limit(bit [7:0] address);
      case ({
        address[7:2], 2'b00
      })
        REG_CAL_DATA: return 18;
        REG_SHOT_IQ, REG_SHOT_STATE: return 3;
        default: return 0;
      endcase
    endfunction

    // One transfer. It starts in the cycle after the previous one completed when called
    // straight after it, so back-to-back transfers have no idle cycle between them.
    task access (bit is_write, bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                 output bit [31:0] read_data, output bit error);
      int waits;
      while (locked) @(posedge vif.clk);
      locked = 1;
      if (aligned_time != longint'($time)) begin
        @(posedge vif.clk);
        #1;
      end
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = is_write;
      vif.paddr = address;
      vif.pwdata = is_write ? data : $urandom;
      vif.pstrb = is_write ? strobe : 4'd0;
      vif.pprot = 3'($urandom);
      @(posedge vif.clk);
      if (!vif.rst_n) rdo_log::fail($sformatf("APB transfer to %h started in reset", address));
      #1;
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready) break;
        if (vif.prdata != 0 || vif.pslverr) begin
          rdo_log::fail($sformatf("PRDATA %h PSLVERR %0d with PREADY low", vif.prdata, vif.pslverr
                        ));
        end
        waits++;
        if (waits > wait_limit(address)) begin
          rdo_log::fail($sformatf("transfer to %h: PREADY low for %0d cycles", address, waits));
        end
      end
      read_data = vif.prdata;
      error = vif.pslverr;
      if (is_write && read_data != 0) begin
        rdo_log::fail($sformatf("PRDATA %h in the access phase of a write", read_data));
      end
      if (error && read_data != 0) rdo_log::fail($sformatf("PRDATA %h with PSLVERR", read_data));
      last_waits = waits;
      if ({address[7:2], 2'b00} == REG_CAL_DATA && waits > worst_cal_waits) worst_cal_waits = waits;
      if (({address[7:2], 2'b00} == REG_SHOT_IQ || {address[7:2], 2'b00} == REG_SHOT_STATE) &&
          waits > worst_shot_waits) begin
        worst_shot_waits = waits;
      end
      accesses++;
      if (error) errors_seen++;
      if (is_write && !error) scoreboard.on_write(address, data, strobe);
      #1;
      idle_bus();
      aligned_time = longint'($time);
      locked = 0;
    endtask

    task write(bit [7:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
      bit [31:0] ignored;
      bit error;
      access (1, address, data, strobe, ignored, error);
      if (error) rdo_log::fail($sformatf("PSLVERR on a write to %h", address));
    endtask

    task read(bit [7:0] address, output bit [31:0] data);
      bit error;
      access (0, address, 0, 0, data, error);
      if (error) rdo_log::fail($sformatf("PSLVERR on a read of %h", address));
    endtask

    task expect_read(bit [7:0] address, bit [31:0] expected, string what);
      bit [31:0] value;
      read(address, value);
      rdo_log::check(value == expected, $sformatf(
                     "%s: register %h reads %h, expected %h", what, address, value, expected));
    endtask

    // Response rules outside the access phase, checked in every cycle
    task run();
      bit rst_before;
      rst_before = 0;
      idle_bus();
      forever begin
        @(posedge vif.clk);
        if (rst_before && vif.rst_n && !(vif.psel && vif.penable) &&
            (vif.pready || vif.pslverr || vif.prdata != 0)) begin
          rdo_log::fail($sformatf(
                        "outside the access phase: PREADY %0d PSLVERR %0d PRDATA %h",
                        vif.pready,
                        vif.pslverr,
                        vif.prdata
                        ));
        end
        rst_before = vif.rst_n;
      end
    endtask

  endclass

endpackage
