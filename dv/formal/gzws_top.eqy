[gold]
read_slang -f gold.f --top gzws_top --keep-hierarchy

[gate]
read_slang -f gate.f --top gzws_top --keep-hierarchy

# The hierarchy is kept while reading so that every RAM instance gets a module of its own,
# whose ports keep their widths when it is emptied. One shared black box would take the
# widths of the first instance and truncate the bank addresses.
[script]
blackbox gzws_ram_1rw*
flatten
expose -evert t:gzws_ram_1rw*
memory_collect
memory_map
opt_clean

# one partition per net rather than per bit
[collect *]
join *

[strategy sat]
use sat
depth 5
