-F rtl/common/common.f
-F rtl/xor/xor.f
