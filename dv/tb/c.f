dv/model/pnj_model.c
dv/gen/pnj_gen.c
