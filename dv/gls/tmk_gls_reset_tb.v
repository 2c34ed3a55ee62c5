// Reset of the synthesized netlist from an unknown state, run by make netlist-x
`timescale 1ns / 1ps
module tmk_gls_reset_tb;

  parameter integer ResetCycles = 16;
  parameter integer CheckCycles = 200;
  localparam integer Controls = 8;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b0;

  wire pready_o;
  wire pslverr_o;
  wire aw_valid_o;
  wire w_valid_o;
  wire b_ready_o;
  wire ar_valid_o;
  wire r_ready_o;
  wire irq_o;

  wire [Controls-1:0] control;
  // Valid, ready and irq outputs must also be low in reset, PSLVERR only known
  wire [Controls-1:0] low_in_reset = 8'b1011_1111;
  reg [8*12*Controls-1:0] names;

  integer cycle;
  integer errors = 0;
  integer checks = 0;
  integer index;

  // 400 MHz
  always #1.25 clk_i = ~clk_i;

  // Inputs idle: no APB transfer, no AXI response, every ready low
  tmk_tb u_tb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .paddr_i    ('0),
      .psel_i     (1'b0),
      .penable_i  (1'b0),
      .pwrite_i   (1'b0),
      .pwdata_i   ('0),
      .pstrb_i    ('0),
      .pready_o   (pready_o),
      .prdata_o   (),
      .pslverr_o  (pslverr_o),
      .aw_valid_o (aw_valid_o),
      .aw_ready_i (1'b0),
      .aw_id_o    (),
      .aw_addr_o  (),
      .aw_len_o   (),
      .aw_size_o  (),
      .aw_burst_o (),
      .aw_lock_o  (),
      .aw_cache_o (),
      .aw_prot_o  (),
      .aw_qos_o   (),
      .aw_region_o(),
      .w_valid_o  (w_valid_o),
      .w_ready_i  (1'b0),
      .w_data_o   (),
      .w_strb_o   (),
      .w_last_o   (),
      .b_valid_i  (1'b0),
      .b_ready_o  (b_ready_o),
      .b_id_i     ('0),
      .b_resp_i   ('0),
      .ar_valid_o (ar_valid_o),
      .ar_ready_i (1'b0),
      .ar_id_o    (),
      .ar_addr_o  (),
      .ar_len_o   (),
      .ar_size_o  (),
      .ar_burst_o (),
      .ar_lock_o  (),
      .ar_cache_o (),
      .ar_prot_o  (),
      .ar_qos_o   (),
      .ar_region_o(),
      .r_valid_i  (1'b0),
      .r_ready_o  (r_ready_o),
      .r_id_i     ('0),
      .r_data_i   ('0),
      .r_resp_i   ('0),
      .r_last_i   (1'b0),
      .irq_o      (irq_o)
  );

  assign control = {pready_o, pslverr_o, aw_valid_o, w_valid_o, b_ready_o, ar_valid_o, r_ready_o, irq_o};

  initial begin
    names = {"pready_o    ", "pslverr_o   ", "aw_valid_o  ", "w_valid_o   ", "b_ready_o   ",
             "ar_valid_o  ", "r_ready_o   ", "irq_o       "};
  end

  function [8*12-1:0] control_name(input integer bit_index);
    control_name = names[bit_index*8*12+:8*12];
  endfunction

  // One sample of every control output
  task check(input in_reset, input [8*24-1:0] where);
    begin
      checks = checks + 1;
      for (index = 0; index < Controls; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          errors = errors + 1;
          $display("netlist-x: %0s is %b %0s (cycle %0d, %0t)", control_name(index), control[index],
                   where, cycle, $time);
        end else if (in_reset && low_in_reset[index] && control[index] !== 1'b0) begin
          errors = errors + 1;
          $display("netlist-x: %0s is high %0s (cycle %0d, %0t)", control_name(index), where, cycle,
                   $time);
        end
      end
    end
  endtask

  // Unknown output bits of the whole ports, for the log only
  function integer unknown_bits(input integer dummy);
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < $bits(u_tb.u_top.axi_req_o); bit_index = bit_index + 1) begin
        if (u_tb.u_top.axi_req_o[bit_index] !== 1'b0 && u_tb.u_top.axi_req_o[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
      for (bit_index = 0; bit_index < $bits(u_tb.u_top.apb_rsp_o); bit_index = bit_index + 1) begin
        if (u_tb.u_top.apb_rsp_o[bit_index] !== 1'b0 && u_tb.u_top.apb_rsp_o[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endfunction

  // Reset from time zero with the clock running, released between edges
  initial begin
    cycle = 0;
    $display("netlist-x: reset low for %0d cycles, outputs checked for %0d cycles after release",
             ResetCycles, CheckCycles);
    @(posedge clk_i);
    for (cycle = 1; cycle <= ResetCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      check(1'b1, "in reset");
      if (cycle < ResetCycles) begin
        @(posedge clk_i);
      end
    end
    $display("netlist-x: %0d unknown bits of %0d on axi_req_o and apb_rsp_o at the end of reset",
             unknown_bits(0), $bits(u_tb.u_top.axi_req_o) + $bits(u_tb.u_top.apb_rsp_o));

    rst_ni = 1'b1;
    cycle  = 0;
    #0.1;
    check(1'b0, "at release");
    for (cycle = 1; cycle <= CheckCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      check(1'b0, "after release");
    end
    $display("netlist-x: %0d unknown bits of %0d on axi_req_o and apb_rsp_o after %0d cycles",
             unknown_bits(0), $bits(u_tb.u_top.axi_req_o) + $bits(u_tb.u_top.apb_rsp_o), CheckCycles);

    if (errors == 0 && checks == ResetCycles + CheckCycles + 1) begin
      $display("netlist-x: PASS %0d control outputs known on %0d samples", Controls, checks);
    end else begin
      $display("netlist-x: FAIL %0d unknown or wrong control samples of %0d", errors, checks);
    end
    $finish;
  end

endmodule
