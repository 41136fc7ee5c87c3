-F ../../../rtl/acf_link.f
../../models/fakeregfile_128x64.v
-F tb.f
