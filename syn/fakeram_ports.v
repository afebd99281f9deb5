// Port declarations of the ASAP7 fakeram macros used by the RAM wrapper.
module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output [31:0] rd_out
);
endmodule

module fakeram7_2048x39 (
    input clk,
    input ce_in,
    input we_in,
    input [10:0] addr_in,
    input [38:0] wd_in,
    output [38:0] rd_out
);
endmodule

module fakeram_256x128 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [127:0] wd_in,
    output [127:0] rd_out
);
endmodule

module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
endmodule

module fakeram7_256x256 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
endmodule
