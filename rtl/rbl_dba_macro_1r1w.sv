// One fakeregfile macro of the kind that the 1R1W RAM wrapper picked. Both
// ports run on the one clock, and the bit mask is unused.
module rbl_dba_macro_1r1w
  import rbl_dba_macro_pkg::*;
#(
    parameter int KIND   = 0,
    parameter int ADDR_W = $clog2(ram_1r1w_depth(KIND)),
    parameter int WIDTH  = ram_1r1w_width(KIND)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  case (KIND)
    0: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (i_wr_data),
          .wmask_in ({WIDTH{1'b1}}),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(o_rd_data)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (i_wr_data),
          .wmask_in ({WIDTH{1'b1}}),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(o_rd_data)
      );
    end
    default:
    begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (i_wr_data),
          .wmask_in ({WIDTH{1'b1}}),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(o_rd_data)
      );
    end
  endcase

endmodule
