// csr unit bound checkers
