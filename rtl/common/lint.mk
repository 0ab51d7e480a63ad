# Lint of the shared primitives, with the behavioral RAMs and with the macros
LINT_UNITS += common common_macros

common_LINT_F := dv/common/common_lint.f
common_LINT_TOP := bhr_common_lint

common_macros_LINT_F := dv/common/common_macros_lint.f
common_macros_LINT_TOP := bhr_common_lint
common_macros_LINT_BLACKBOX := fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_128x64 fakeram7_2048x39 fakeram7_256x34 fakeram7_256x32 fakeram_512x8 fakeram_32x46 \
  fakeram7_64x28 fakeram7_64x25 fakeram_64x22 fakeram7_64x21 fakeram_64x20 fakeregfile_128x64 \
  fakeregfile_64x64 fakeregfile_32x46
