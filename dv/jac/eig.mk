# eigensolver accuracy on the cluster
