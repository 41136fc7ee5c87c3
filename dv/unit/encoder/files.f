+incdir+../../../rtl/include
../../models/fakeregfile_128x64.v
../../../rtl/mem/acf_ram_1r1w.v
../../../rtl/acf_syndrome.v
../../../rtl/acf_enc_frame.v
../../../rtl/acf_enc_parity.v
../../../rtl/acf_enc_out.v
../../../rtl/acf_encoder.v
../../checkers/acf_syndrome_chk.sv
../../checkers/acf_encoder_chk.sv
tb_encoder.sv
