gfh_sect_table.sv
