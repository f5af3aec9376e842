[tasks]
place_r prove r
data_r data r
progress_r prove r
place_c prove c
data_c data c
progress_c prove c
cover_r cover r
cover_c cover c

[options]
prove: mode prove
data: mode prove
data: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
data: smtbmc yices
cover: smtbmc yices

[script]
place_r: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_R -G CHECKS=1 -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
data_r: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_R -G CHECKS=2 -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
progress_r: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_R -G CHECKS=4 -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
cover_r: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_R -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
place_c: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_C -G CHECKS=1 -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
data_c: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_C -G CHECKS=2 -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
progress_c: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_C -G CHECKS=4 -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
cover_c: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_C -f sizes.f gzws_pkg.sv gzws_ram_1rw_free.sv gzws_collector.sv gzws_bank_arbiter.sv gzws_regfile.sv gzws_operand.sv gzws_operand_rows_checker.sv gzws_operand_formal.sv --top gzws_operand_formal
prep -top gzws_operand_formal
flatten
setundef -undriven -anyseq
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
dv/formal/gzws_ram_1rw_free.sv
rtl/gzws_bank_sizes.svh
rtl/gzws_types.svh
rtl/gzws_bank_of.svh
rtl/gzws_bank_address.svh
rtl/gzws_collector.sv
rtl/gzws_bank_arbiter.sv
rtl/gzws_regfile.sv
rtl/gzws_operand.sv
dv/checkers/gzws_operand_rows_checker.sv
dv/formal/gzws_operand_formal.sv
