+incdir+rtl/atc
