+define+ILC_MACROS
-f rtl/ilc.f
