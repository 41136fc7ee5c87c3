// The link layer at a size that lays out whole, inside the range rule
-F ../../rtl/acf_link.f
-GTX_FLITS=64
-GRX_FLITS=16
