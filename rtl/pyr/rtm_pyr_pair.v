// Pixel pairs for the next pyramid level

module rtm_pyr_pair (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        s_valid,
    output wire        s_ready,
    input  wire [15:0] s_data,
    input  wire        s_eol,
    input  wire        s_eof,
    output wire        m_valid,
    input  wire        m_ready,
    output wire [31:0] m_data,
    output wire        m_eol,
    output wire        m_eof
);

  reg         have_first_reg;
  reg  [15:0] first_reg;
  reg         out_valid_reg;
  reg  [31:0] out_data_reg;
  reg         out_eol_reg;
  reg         out_eof_reg;

  wire        out_free = ~out_valid_reg | m_ready;
  wire        accept = s_valid & s_ready;
  wire        complete = accept & (have_first_reg | s_eol);

  assign s_ready = out_free;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;
  assign m_eol   = out_eol_reg;
  assign m_eof   = out_eof_reg;

  // Hold the even pixel of a pair
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      have_first_reg <= 1'b0;
    end else if (accept) begin
      have_first_reg <= ~have_first_reg & ~s_eol;
    end
  end

  always @(posedge clk) begin
    if (accept && !have_first_reg) begin
      first_reg <= s_data;
    end
  end

  // Complete the pair, an odd row end pairs its last pixel with itself
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_reg <= 1'b0;
    end else if (complete) begin
      out_valid_reg <= 1'b1;
    end else if (m_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (complete) begin
      out_data_reg <= have_first_reg ? {s_data, first_reg} : {s_data, s_data};
      out_eol_reg  <= s_eol;
      out_eof_reg  <= s_eof;
    end
  end

endmodule
