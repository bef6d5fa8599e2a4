dv/model/ilc_model.c
dv/model/ilc_nand_model.c
dv/model/ilc_sb.c
