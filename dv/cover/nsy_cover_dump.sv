module nsy_cover_dump;

  import "DPI-C" context function void nsy_cover_write();

  final nsy_cover_write();

endmodule
