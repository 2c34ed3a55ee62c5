// Cover module of the harness on the netlist, bound in place of tmk_tb_cover
module tmk_gls_cover;

  // The harness calls this at the end of every frame. The netlist build
  // collects no cover, so the call only needs a scope to land in.
  export "DPI-C" function tmk_cover_frame;

  function automatic void tmk_cover_frame(
      input int frame_levels, input int lr, input int median, input int refine_low,
      input int refine_high, input int left_edge, input int gray, input int outside,
      input int outside_policy, input int tie_fail, input int margin_fail, input int disparity_page,
      input int confidence_page, input int window_offset);
  endfunction

endmodule

bind tmk_tb tmk_gls_cover u_cover ();
