module tsh_ram_tiling_tb;
  import tsh_macro_census_pkg::*;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    macro_e      sp_macro;
    int unsigned sp_tiles;
    macro_e      rf_macro;
    int unsigned rf_tiles;
  } shape_t;

  // the shape table of the memories document, in its order
  localparam int unsigned SHAPE_COUNT = 32;
  localparam shape_t SHAPES[SHAPE_COUNT] = '{
      '{120, 384, FAKERAM7_128X64, 6, FAKEREGFILE_128X64, 6},
      '{40, 384, FAKERAM7_64X28, 14, FAKEREGFILE_64X64, 6},
      '{160, 384, FAKERAM_256X128, 3, FAKEREGFILE_64X64, 18},
      '{256, 384, FAKERAM_256X128, 3, FAKEREGFILE_128X64, 12},
      '{120, 64, FAKERAM7_128X64, 1, FAKEREGFILE_128X64, 1},
      '{40, 64, NO_MACRO, 0, NO_MACRO, 0},
      '{256, 64, FAKERAM_256X64, 1, FAKEREGFILE_128X64, 2},
      '{128, 256, FAKERAM7_64X256, 2, FAKEREGFILE_128X64, 4},
      '{32, 192, FAKERAM_32X46, 5, FAKEREGFILE_32X46, 5},
      '{128, 192, FAKERAM7_128X64, 3, FAKEREGFILE_128X64, 3},
      '{256, 192, FAKERAM_256X64, 3, FAKEREGFILE_128X64, 6},
      '{16, 192, NO_MACRO, 0, NO_MACRO, 0},
      '{64, 192, FAKERAM7_64X28, 7, FAKEREGFILE_64X64, 3},
      '{8, 256, NO_MACRO, 0, NO_MACRO, 0},
      '{24, 256, FAKERAM_32X46, 6, FAKEREGFILE_32X46, 6},
      '{32, 256, FAKERAM_32X46, 6, FAKEREGFILE_32X46, 6},
      '{30, 136, NO_MACRO, 0, NO_MACRO, 0},
      '{64, 136, FAKERAM7_64X28, 5, FAKEREGFILE_32X46, 6},
      '{80, 18, NO_MACRO, 0, NO_MACRO, 0},
      '{240, 18, FAKERAM_64X20, 4, FAKEREGFILE_32X46, 4},
      '{512, 18, FAKERAM_512X8, 3, FAKEREGFILE_32X46, 8},
      '{512, 16, FAKERAM_512X8, 2, FAKEREGFILE_128X64, 1},
      '{36, 408, FAKERAM7_64X256, 2, FAKEREGFILE_64X64, 7},
      '{12, 784, FAKERAM_32X46, 18, FAKEREGFILE_32X46, 18},
      '{27, 180, FAKERAM_32X46, 4, FAKEREGFILE_32X46, 4},
      '{160, 48, FAKERAM7_64X25, 6, FAKEREGFILE_64X64, 3},
      '{480, 48, FAKERAM_512X8, 6, FAKEREGFILE_128X64, 4},
      '{1024, 48, FAKERAM_512X8, 12, FAKEREGFILE_128X64, 8},
      '{1024, 40, FAKERAM_512X8, 10, FAKEREGFILE_32X46, 32},
      '{320, 128, FAKERAM7_128X64, 6, FAKEREGFILE_64X64, 10},
      '{960, 128, FAKERAM_256X128, 4, FAKEREGFILE_64X64, 30},
      '{2048, 128, FAKERAM_256X128, 8, FAKEREGFILE_128X64, 32}
  };

  // every macro model records where it sits
  bind fakeram7_128x64 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_128X64)) u_census ();
  bind fakeram7_2048x39 tsh_macro_census #(
      .KIND(tsh_macro_census_pkg::FAKERAM7_2048X39)
  ) u_census ();
  bind fakeram7_256x256 tsh_macro_census #(
      .KIND(tsh_macro_census_pkg::FAKERAM7_256X256)
  ) u_census ();
  bind fakeram7_256x32 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_256X32)) u_census ();
  bind fakeram7_256x34 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_256X34)) u_census ();
  bind fakeram7_64x21 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_64X21)) u_census ();
  bind fakeram7_64x25 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_64X25)) u_census ();
  bind fakeram7_64x256 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_64X256)) u_census ();
  bind fakeram7_64x28 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM7_64X28)) u_census ();
  bind fakeram_256x128 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM_256X128)) u_census ();
  bind fakeram_256x64 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM_256X64)) u_census ();
  bind fakeram_32x46 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM_32X46)) u_census ();
  bind fakeram_512x8 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM_512X8)) u_census ();
  bind fakeram_64x20 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM_64X20)) u_census ();
  bind fakeram_64x22 tsh_macro_census #(.KIND(tsh_macro_census_pkg::FAKERAM_64X22)) u_census ();
  bind fakeregfile_128x64 tsh_macro_census #(
      .KIND(tsh_macro_census_pkg::FAKEREGFILE_128X64)
  ) u_census ();
  bind fakeregfile_32x46 tsh_macro_census #(
      .KIND(tsh_macro_census_pkg::FAKEREGFILE_32X46)
  ) u_census ();
  bind fakeregfile_64x64 tsh_macro_census #(
      .KIND(tsh_macro_census_pkg::FAKEREGFILE_64X64)
  ) u_census ();

  for (genvar shape = 0; shape < SHAPE_COUNT; shape++) begin : g_shape
    tsh_ram_tiling_test #(
        .DEPTH   (SHAPES[shape].depth),
        .WIDTH   (SHAPES[shape].width),
        .SP_MACRO(SHAPES[shape].sp_macro),
        .SP_TILES(SHAPES[shape].sp_tiles),
        .RF_MACRO(SHAPES[shape].rf_macro),
        .RF_TILES(SHAPES[shape].rf_tiles)
    ) u_test ();
  end

  initial begin
    #2;
    $finish;
  end

endmodule
