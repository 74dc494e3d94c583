[gold]
read_slang rtl/mrb_pkg.sv rtl/mrb_cache_pkg.sv rtl/mrb_fifo.sv rtl/mrb_cache_reader.sv --top mrb_cache_reader
prep -top mrb_cache_reader
memory_map

[gate]
read_slang rtl/mrb_pkg.sv rtl/mrb_cache_pkg.sv rtl/mrb_fifo.sv mutant/mrb_cache_reader.sv --top mrb_cache_reader
prep -top mrb_cache_reader
memory_map

[strategy sat]
use sat
depth 5
