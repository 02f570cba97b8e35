+incdir+rtl/include
