// Synchronous FIFO, flops when small and a RAM wrapper when large

module rtm_fifo #(
    parameter integer DATA_W  = 32,
    parameter integer DEPTH   = 16,
    parameter integer CNT_W   = $clog2(DEPTH + 1),
    parameter integer USE_RAM = (DATA_W * DEPTH > 4096) ? 1 : 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [DATA_W-1:0] s_data,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data,
    output wire [ CNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;

  generate
    if (USE_RAM == 0) begin : g_flops

      reg  [DATA_W-1:0] mem         [0:DEPTH-1];
      reg  [ PTR_W-1:0] wr_ptr_reg;
      reg  [ PTR_W-1:0] rd_ptr_reg;
      reg  [ CNT_W-1:0] count_reg;

      assign s_ready = (count_reg != DEPTH[CNT_W-1:0]);
      assign m_valid = (count_reg != {CNT_W{1'b0}});
      assign m_data  = mem[rd_ptr_reg];
      assign count   = count_reg;

      // Store data without reset
      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_reg] <= s_data;
        end
      end

      // Advance pointers
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {CNT_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
        end
      end

    end else begin : g_ram

      // RAM holds the body, two output registers hide its read latency
      reg  [ PTR_W-1:0] wr_ptr_reg;
      reg  [ PTR_W-1:0] rd_ptr_reg;
      reg  [ CNT_W-1:0] ram_count_reg;
      reg  [ CNT_W-1:0] count_reg;
      reg               rd_pending_reg;
      reg  [DATA_W-1:0] out_data_reg    [0:1];
      reg  [       1:0] out_count_reg;
      reg               out_head_reg;
      wire [DATA_W-1:0] ram_rd_data;

      wire ram_has = (ram_count_reg != {CNT_W{1'b0}});
      wire room = ({1'b0, out_count_reg} + {1'b0, rd_pending_reg}) < 3'd2 ||
                  (({1'b0, out_count_reg} + {1'b0, rd_pending_reg}) == 3'd2 && pop);
      wire ram_rd = ram_has & room;

      assign s_ready = (count_reg != DEPTH[CNT_W-1:0]);
      assign m_valid = (out_count_reg != 2'd0);
      assign m_data  = out_data_reg[out_head_reg];
      assign count   = count_reg;

      rtm_ram_1r1w #(
          .DATA_W(DATA_W),
          .DEPTH (DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data),
          .rd_en  (ram_rd),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );

      // Track RAM body and the read in flight
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_ptr_reg     <= {PTR_W{1'b0}};
          rd_ptr_reg     <= {PTR_W{1'b0}};
          ram_count_reg  <= {CNT_W{1'b0}};
          count_reg      <= {CNT_W{1'b0}};
          rd_pending_reg <= 1'b0;
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (ram_rd) begin
            rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          ram_count_reg  <= ram_count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, ram_rd};
          count_reg      <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
          rd_pending_reg <= ram_rd;
        end
      end

      // Output registers, a two-entry ring
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          out_count_reg <= 2'd0;
          out_head_reg  <= 1'b0;
        end else begin
          out_count_reg <= out_count_reg + {1'b0, rd_pending_reg} - {1'b0, pop};
          if (pop) begin
            out_head_reg <= ~out_head_reg;
          end
        end
      end

      always @(posedge clk) begin
        if (rd_pending_reg) begin
          out_data_reg[out_head_reg^out_count_reg[0]] <= ram_rd_data;
        end
      end

    end
  endgenerate

endmodule
