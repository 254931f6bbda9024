// csr unit sources, in dependency order
