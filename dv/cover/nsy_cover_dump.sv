module nsy_cover_dump;

  import "DPI-C" function void nsy_cover_write();

  final nsy_cover_write();

endmodule
