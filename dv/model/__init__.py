# Cassiar-LSU reference model
