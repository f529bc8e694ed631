// Reference model, paths relative to this file
+incdir+.
cq_model_pkg.sv
