// Compaction network testbench
../../../rtl/acf_compact.v
tb_compact.sv
