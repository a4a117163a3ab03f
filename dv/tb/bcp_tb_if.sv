`timescale 1ns / 100fs
`include "bcp_defs.vh"

// Every interface drives through a clocking block with a 1 ns output skew and
// samples with #1step, so values read at an edge are those the DUT saw.

interface bcp_sys_if (
    input logic clk
);
  logic rst_n = 1'b0;
  logic irq;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    input irq;
  endclocking
endinterface

// the 24 lanes as one bus, lane i at [64*i +: 64], [8*i +: 8] and bit i
interface bcp_link_bus_if (
    input logic clk
);
  logic [`BCP_NUM_MOD*64-1:0] tdata = '0;
  logic [ `BCP_NUM_MOD*8-1:0] tuser = '0;
  logic [   `BCP_NUM_MOD-1:0] tvalid = '0;
  logic [   `BCP_NUM_MOD-1:0] tready;

  clocking cb @(posedge clk);
    default input #1step output #1;
    inout tdata, tuser, tvalid;
    input tready;
  endclocking
endinterface

interface bcp_axi_if (
    input logic clk,
    input logic rst_n
);
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awvalid;
  logic        awready = 1'b0;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready = 1'b0;
  logic [ 3:0] bid = '0;
  logic [ 1:0] bresp = '0;
  logic        bvalid = 1'b0;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arvalid;
  logic        arready = 1'b0;
  logic [ 3:0] rid = '0;
  logic [63:0] rdata = '0;
  logic [ 1:0] rresp = '0;
  logic        rlast = 1'b0;
  logic        rvalid = 1'b0;
  logic        rready;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input rst_n;
    input awid, awaddr, awlen, awsize, awburst, awvalid;
    input wdata, wstrb, wlast, wvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arvalid;
    input rready;
    output awready, wready;
    output bid, bresp, bvalid;
    output arready;
    output rid, rdata, rresp, rlast, rvalid;
  endclocking
endinterface

interface bcp_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata;
    input prdata, pready, pslverr;
  endclocking
endinterface

// gate inputs are asynchronous, so they are driven directly
interface bcp_gate_if (
    input logic clk
);
  logic [3:0] gate_in = '0;
endinterface
