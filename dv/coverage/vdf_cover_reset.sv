module vdf_cover_reset (
    input logic i_rst_n
);

  import "DPI-C" function void vdf_cover_zero();

  always @(posedge i_rst_n) vdf_cover_zero();

endmodule

// the top module of every testbench; a module that a build does not hold is skipped
bind vdf_top vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_issue vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_retire vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_lsq vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_unpack vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_round vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_mul vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_div vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_elem vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
bind vdf_bin vdf_cover_reset u_cover_reset (.i_rst_n(i_rst_n));
