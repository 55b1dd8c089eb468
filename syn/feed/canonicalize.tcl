# The frontend builds a separate copy of the whole buffer select for every byte that a transposer
# reads (1.7 million wire bits in one module), and the first check pass of synthesis took 15
# minutes on them. Merging the copies first brings that module to 112,000 wire bits.
opt_merge
