-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/setup/setup.f
