module ok_tb_index_preset
  import ok_pkg::*;
();

  export "DPI-C" function tb_preset_index;

  // the ring and the front-end checker count from the same start, so all three move together
  function automatic void tb_preset_index(input int start);
    ok_frontend.next_index = index_t'(start);
    ok_frontend.u_ring.wr_index = index_t'(start);
    ok_frontend.u_ok_frontend_checker.expected_index = index_t'(start);
  endfunction

endmodule

bind ok_frontend ok_tb_index_preset u_tb_index_preset ();
