# the report sets the port clock's latency of each corner itself, so laypnr
# must stop aligning it to the tree that it kept in the database
align_virtual_clocks -stop
