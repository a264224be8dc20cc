+incdir+rtl/include
rtl/ingress/apl_ingress_crd.v
rtl/ingress/apl_ingress_mask.v
rtl/ingress/apl_ingress_req.v
rtl/ingress/apl_ingress_tx.v
rtl/ingress/apl_ingress.v
