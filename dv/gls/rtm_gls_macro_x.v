// Macro models reading unwritten words

`timescale 1ns / 1ps

module rtm_gls_macro_x (
    input  wire       clk,
    output reg        done,
    output reg  [7:0] failures
);
  localparam integer MACROS = 7;

  reg          read_en;
  wire [255:0] ram_256x256;
  wire [ 38:0] ram_2048x39;
  wire [ 63:0] ram_128x64;
  wire [ 31:0] ram_256x32;
  wire [ 63:0] regfile_128x64;
  wire [ 63:0] regfile_64x64;
  wire [ 45:0] regfile_32x46;

  fakeram7_256x256 u_ram_256x256 (
      .clk    (clk),
      .ce_in  (read_en),
      .we_in  (1'b0),
      .addr_in(8'd17),
      .wd_in  (256'd0),
      .rd_out (ram_256x256)
  );

  fakeram7_2048x39 u_ram_2048x39 (
      .clk    (clk),
      .ce_in  (read_en),
      .we_in  (1'b0),
      .addr_in(11'd17),
      .wd_in  (39'd0),
      .rd_out (ram_2048x39)
  );

  fakeram7_128x64 u_ram_128x64 (
      .clk    (clk),
      .ce_in  (read_en),
      .we_in  (1'b0),
      .addr_in(7'd17),
      .wd_in  (64'd0),
      .rd_out (ram_128x64)
  );

  fakeram7_256x32 u_ram_256x32 (
      .clk    (clk),
      .ce_in  (read_en),
      .we_in  (1'b0),
      .addr_in(8'd17),
      .wd_in  (32'd0),
      .rd_out (ram_256x32)
  );

  fakeregfile_128x64 u_regfile_128x64 (
      .rclk     (clk),
      .ren_in   (read_en),
      .raddr_in (7'd17),
      .rdata_out(regfile_128x64),
      .wclk     (clk),
      .wen_in   (1'b0),
      .waddr_in (7'd0),
      .wdata_in (64'd0),
      .wmask_in (64'd0)
  );

  fakeregfile_64x64 u_regfile_64x64 (
      .rclk     (clk),
      .ren_in   (read_en),
      .raddr_in (6'd17),
      .rdata_out(regfile_64x64),
      .wclk     (clk),
      .wen_in   (1'b0),
      .waddr_in (6'd0),
      .wdata_in (64'd0),
      .wmask_in (64'd0)
  );

  fakeregfile_32x46 u_regfile_32x46 (
      .rclk     (clk),
      .ren_in   (read_en),
      .raddr_in (5'd17),
      .rdata_out(regfile_32x46),
      .wclk     (clk),
      .wen_in   (1'b0),
      .waddr_in (5'd0),
      .wdata_in (46'd0),
      .wmask_in (46'd0)
  );

  // Report a word that is not unknown in every bit
  task expect_unknown;
    input [8*20-1:0] name;
    input [255:0] value;
    input integer width;
    integer index;
    integer known;
    begin
      known = 0;
      for (index = 0; index < width; index = index + 1) begin
        if (value[index] === 1'b0 || value[index] === 1'b1) known = known + 1;
      end
      if (known != 0) begin
        failures = failures + 1;
        $display("gls-xstart: FAIL %0s read %0d known bits from an unwritten word", name, known);
      end
    end
  endtask

  // Read word 17 of every macro once, nothing having been written
  initial begin
    done = 1'b0;
    failures = 8'd0;
    read_en = 1'b1;
    @(posedge clk);
    #1;
    read_en = 1'b0;
    expect_unknown("fakeram7_256x256", ram_256x256, 256);
    expect_unknown("fakeram7_2048x39", {217'd0, ram_2048x39}, 39);
    expect_unknown("fakeram7_128x64", {192'd0, ram_128x64}, 64);
    expect_unknown("fakeram7_256x32", {224'd0, ram_256x32}, 32);
    expect_unknown("fakeregfile_128x64", {192'd0, regfile_128x64}, 64);
    expect_unknown("fakeregfile_64x64", {192'd0, regfile_64x64}, 64);
    expect_unknown("fakeregfile_32x46", {210'd0, regfile_32x46}, 46);
    $display("gls-xstart: %0d macro models read an unwritten word, %0d of them not all unknown",
             MACROS, failures);
    done = 1'b1;
  end
endmodule
