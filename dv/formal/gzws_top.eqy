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

# Wide partitions, such as the payload of a dispatch queue, take minutes in the SAT
# solver of Yosys and seconds in abc pdr, so a partition that sat has not proved within
# 20 s is passed on to pdr.
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
