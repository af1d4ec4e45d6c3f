// Single-port RAM: IHP SG13G2 macros for synthesis, a plain array in simulation
module ufd_sram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 60
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic [        WIDTH-1:0] wmask,
    output logic [        WIDTH-1:0] rdata
);

`ifndef SYNTHESIS

  // Behavioral model
  // The array is packed on purpose. Verilator 5.052 under --x-initial unique gives every word
  // of an unpacked array the same start-up value, whereas a packed array gets random bits
  // throughout, so an unwritten word reads as its own seeded garbage.
  logic [DEPTH-1:0][WIDTH-1:0] memory;

  always_ff @(posedge clk) begin
    if (en && we) begin
      memory[addr] <= (memory[addr] & ~wmask) | (wdata & wmask);
    end
    if (en && !we) begin
      rdata <= memory[addr];
    end
  end

`else

  // Macro ports shared by every shape
  logic read_enable;
  logic write_enable;

  assign read_enable  = en && !we;
  assign write_enable = en && we;

  if (DEPTH == 64 && WIDTH <= 192) begin : g_depth64
    localparam int unsigned MACROS = (WIDTH + 63) / 64;
    localparam int unsigned WIDE_W = MACROS * 64;

    logic [WIDE_W-1:0] wide_wdata;
    logic [WIDE_W-1:0] wide_wmask;
    logic [WIDE_W-1:0] wide_rdata;

    assign wide_wdata = WIDE_W'(wdata);
    assign wide_wmask = WIDE_W'(wmask);
    assign rdata      = wide_rdata[WIDTH-1:0];

    for (genvar index = 0; index < MACROS; index++) begin : g_macro
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (write_enable),
          .A_REN      (read_enable),
          .A_ADDR     (addr),
          .A_DIN      (wide_wdata[index*64+:64]),
          .A_DLY      (1'b1),
          .A_DOUT     (wide_rdata[index*64+:64]),
          .A_BM       (wide_wmask[index*64+:64]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(6'd0),
          .A_BIST_DIN (64'd0),
          .A_BIST_BM  (64'd0)
      );
    end

  end else if (DEPTH == 256 && WIDTH <= 16) begin : g_depth256
    logic [15:0] wide_rdata;

    assign rdata = wide_rdata[WIDTH-1:0];

    RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (addr),
        .A_DIN      (16'(wdata)),
        .A_DLY      (1'b1),
        .A_DOUT     (wide_rdata),
        .A_BM       (16'(wmask)),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(8'd0),
        .A_BIST_DIN (16'd0),
        .A_BIST_BM  (16'd0)
    );

  end else if (DEPTH == 1024 && WIDTH <= 8) begin : g_depth1024
    logic [7:0] wide_rdata;

    assign rdata = wide_rdata[WIDTH-1:0];

    RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (addr),
        .A_DIN      (8'(wdata)),
        .A_DLY      (1'b1),
        .A_DOUT     (wide_rdata),
        .A_BM       (8'(wmask)),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(10'd0),
        .A_BIST_DIN (8'd0),
        .A_BIST_BM  (8'd0)
    );

  end else if (DEPTH == 1536 && WIDTH <= 16) begin : g_depth1536
    // Words 0 to 1023 live in the 1024-word macro and 1024 to 1535 in the 512-word one. The
    // output select is captured with the read, so rdata holds until the next read.
    logic        upper;
    logic        upper_q;
    logic [15:0] lower_rdata;
    logic [15:0] upper_rdata;

    assign upper = addr[10];

    always_ff @(posedge clk) begin
      if (read_enable) begin
        upper_q <= upper;
      end
    end

    assign rdata = upper_q ? upper_rdata[WIDTH-1:0] : lower_rdata[WIDTH-1:0];

    RM_IHPSG13_1P_1024x16_c2_bm_bist u_lower (
        .A_CLK      (clk),
        .A_MEN      (en && !upper),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (addr[9:0]),
        .A_DIN      (16'(wdata)),
        .A_DLY      (1'b1),
        .A_DOUT     (lower_rdata),
        .A_BM       (16'(wmask)),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(10'd0),
        .A_BIST_DIN (16'd0),
        .A_BIST_BM  (16'd0)
    );

    RM_IHPSG13_1P_512x16_c2_bm_bist u_upper (
        .A_CLK      (clk),
        .A_MEN      (en && upper),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (addr[8:0]),
        .A_DIN      (16'(wdata)),
        .A_DLY      (1'b1),
        .A_DOUT     (upper_rdata),
        .A_BM       (16'(wmask)),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(9'd0),
        .A_BIST_DIN (16'd0),
        .A_BIST_BM  (16'd0)
    );

  end else begin : g_unsupported
    $error("ufd_sram_sp: no SG13G2 macro arrangement for %0d x %0d", DEPTH, WIDTH);
  end

`endif

endmodule
